"""cocotb module: CTRL.ABORT swept over an OP_UPDATE that runs no core pass (the OP_INIT and
OP_SQUEEZE sweeps: grp_ctx_abort_noblock_init, grp_ctx_abort_noblock_squeeze; each sweep is a
simulation of its own, as one sweep takes about half the simulation's budget at
Datacenter-RoT)."""

import pyuvm

from tc_ctx_abort_noblock_update import HceCtxAbortNoblockUpdateTest

pyuvm.test()(HceCtxAbortNoblockUpdateTest)
