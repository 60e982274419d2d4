"""cocotb module: top_ctx_update_cycles with and without context affinity."""

import pyuvm

from tc_ctx_perf import HceCtxPerfTest

pyuvm.test()(HceCtxPerfTest)
