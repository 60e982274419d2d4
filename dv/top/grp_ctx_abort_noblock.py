"""cocotb module: CTRL.ABORT swept over session parts that run no core pass."""

import pyuvm

from tc_ctx_abort_noblock_init import HceCtxAbortNoblockInitTest
from tc_ctx_abort_noblock_squeeze import HceCtxAbortNoblockSqueezeTest
from tc_ctx_abort_noblock_update import HceCtxAbortNoblockUpdateTest

pyuvm.test()(HceCtxAbortNoblockUpdateTest)
pyuvm.test()(HceCtxAbortNoblockInitTest)
pyuvm.test()(HceCtxAbortNoblockSqueezeTest)
