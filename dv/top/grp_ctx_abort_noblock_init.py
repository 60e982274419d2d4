"""cocotb module: CTRL.ABORT swept over an OP_INIT that runs no core pass."""

import pyuvm

from tc_ctx_abort_noblock_init import HceCtxAbortNoblockInitTest

pyuvm.test()(HceCtxAbortNoblockInitTest)
