"""cocotb module: the chain throughput figure (Datacenter-RoT)."""

import pyuvm

from tc_seq_chain_perf import HceSeqChainPerfTest

pyuvm.test()(HceSeqChainPerfTest)
