"""cocotb module: tree jobs: random trees, node stack spill and refill."""

import pyuvm

from tc_tree_random import HceTreeRandomTest
from tc_tree_spill import HceTreeSpillTest

pyuvm.test()(HceTreeRandomTest)
pyuvm.test()(HceTreeSpillTest)
