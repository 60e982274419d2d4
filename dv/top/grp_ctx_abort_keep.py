"""cocotb module: CTRL.ABORT and queue disable swept over the end of an OP_FINAL with
FLAG_KEEP_CTX (and a queue disable over an OP_UPDATE with a core pass)."""

import pyuvm

from tc_ctx_abort_keep_final import HceCtxAbortKeepFinalTest
from tc_ctx_qdisable_keep import HceCtxQdisableKeepTest

pyuvm.test()(HceCtxAbortKeepFinalTest)
pyuvm.test()(HceCtxQdisableKeepTest)
