"""cocotb module: single- and double-bit errors in the node stack of tree jobs."""

import pyuvm

from tc_tree_ecc import HceTreeEccTest

pyuvm.test()(HceTreeEccTest)
