"""cocotb module: keyed sessions (HMAC, KMAC, KMACXOF) and the key-change rule."""

import pyuvm

from tc_ctx_keyed import HceCtxKeyedTest

pyuvm.test()(HceCtxKeyedTest)
