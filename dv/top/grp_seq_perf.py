"""cocotb module: the chain and tree throughput figures (Datacenter-RoT)."""

import pyuvm

from tc_seq_chain_perf import HceSeqChainPerfTest
from tc_seq_tree_perf import HceSeqTreePerfTest

pyuvm.test()(HceSeqChainPerfTest)
pyuvm.test()(HceSeqTreePerfTest)
