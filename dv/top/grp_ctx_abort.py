"""cocotb module: CTRL.ABORT of a session part during its restore and during its commit."""

import pyuvm

from tc_ctx_abort_part import HceCtxAbortPartTest

pyuvm.test()(HceCtxAbortPartTest)
