"""cocotb module: CTRL.ABORT of a session part at its commit request."""

import pyuvm

from tc_ctx_abort_commit import HceCtxAbortCommitTest

pyuvm.test()(HceCtxAbortCommitTest)
