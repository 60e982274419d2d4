"""cocotb module: multi-part sessions: interleaved sessions, squeeze continuation, two queues,
bad inputs, context prefixes of chain and tree jobs, reset with sessions open."""

import pyuvm

from tc_ctx_bad import HceCtxBadTest
from tc_ctx_prefix import HceCtxPrefixTest
from tc_ctx_random import HceCtxRandomTest
from tc_ctx_reset import HceCtxResetTest
from tc_ctx_squeeze import HceCtxSqueezeTest
from tc_ctx_two_queues import HceCtxTwoQueuesTest

pyuvm.test()(HceCtxRandomTest)
pyuvm.test()(HceCtxSqueezeTest)
pyuvm.test()(HceCtxTwoQueuesTest)
pyuvm.test()(HceCtxBadTest)
pyuvm.test()(HceCtxPrefixTest)
pyuvm.test()(HceCtxResetTest)
