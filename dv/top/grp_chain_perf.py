"""cocotb module: the chain target (top_chain_16x15_eclk) and the chain pairing rate."""

import pyuvm

from tc_chain_perf import HceChainPerfTest

pyuvm.test()(HceChainPerfTest)
