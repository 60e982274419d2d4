"""cocotb module: CTRL.ABORT swept over an OP_SQUEEZE that runs no core pass."""

import pyuvm

from tc_ctx_abort_noblock_squeeze import HceCtxAbortNoblockSqueezeTest

pyuvm.test()(HceCtxAbortNoblockSqueezeTest)
