"""cocotb module: CTRL.ABORT of a session part at its restore request."""

import pyuvm

from tc_ctx_abort_restore import HceCtxAbortRestoreTest

pyuvm.test()(HceCtxAbortRestoreTest)
