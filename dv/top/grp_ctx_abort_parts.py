"""cocotb module: CTRL.ABORT swept over the end of OP_INIT, OP_UPDATE, OP_FINAL and OP_SQUEEZE
parts that run a core pass, and over the restore of such parts."""

import pyuvm

from tc_ctx_abort_parts import HceCtxAbortPartsTest
from tc_ctx_abort_stream import HceCtxAbortStreamTest
from tc_ctx_abort_squeeze import HceCtxAbortSqueezeTest

pyuvm.test()(HceCtxAbortPartsTest)
pyuvm.test()(HceCtxAbortSqueezeTest)
pyuvm.test()(HceCtxAbortStreamTest)
