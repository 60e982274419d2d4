"""cocotb module: CTRL.ABORT swept over an OP_CLEAR."""

import pyuvm

from tc_ctx_abort_clear import HceCtxAbortClearTest

pyuvm.test()(HceCtxAbortClearTest)
