"""cocotb module: XOF squeeze continuation from a spread of saved rate-block positions."""

import pyuvm

from tc_ctx_sqz_pos import HceCtxSqzPosTest

pyuvm.test()(HceCtxSqzPosTest)
