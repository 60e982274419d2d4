"""cocotb module: squeeze continuation of KMACXOF sessions."""

import pyuvm

from tc_ctx_squeeze_kmacxof import HceCtxSqueezeKmacxofTest

pyuvm.test()(HceCtxSqueezeKmacxofTest)
