"""cocotb module: multi-part sessions end to end and the update latency (PERF)."""

import pyuvm

from tc_ctx_smoke import HceCtxSmokeTest

pyuvm.test()(HceCtxSmokeTest)
