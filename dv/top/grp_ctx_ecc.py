"""cocotb module: single- and double-bit errors in a context slot before its restore."""

import pyuvm

from tc_ctx_ecc import HceCtxEccTest

pyuvm.test()(HceCtxEccTest)
