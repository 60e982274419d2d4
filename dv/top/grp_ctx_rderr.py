"""cocotb module: read errors on the source of session parts."""

import pyuvm

from tc_ctx_rderr import HceCtxReadErrorTest

pyuvm.test()(HceCtxReadErrorTest)
