"""cocotb module: CTRL.ABORT at every phase of a session part, and the jobs after it."""

import pyuvm

from tc_ctx_abort_phases import HceCtxAbortPhasesTest

pyuvm.test()(HceCtxAbortPhasesTest)
