"""cocotb module: interleaved multi-part sessions on every queue over shared and distinct
context slots, parts back to back, with queue disables and CTRL.ABORT at seeded cycles."""

import pyuvm

from tc_ctx_interleave_cut import HceCtxInterleaveCutTest

pyuvm.test()(HceCtxInterleaveCutTest)
