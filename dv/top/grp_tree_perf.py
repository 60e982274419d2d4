"""cocotb module: the tree target (top_tree_sha256_eclk_per_node) and the tree pairing rate."""

import pyuvm

from tc_tree_perf import HceTreePerfTest

pyuvm.test()(HceTreePerfTest)
