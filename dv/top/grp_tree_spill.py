"""cocotb module: tree jobs whose node stack spills and refills: AXI errors on the spill writes
and refill reads, and spill and refill of SHA-256, SHA-512 and SHAKE256 trees."""

import pyuvm

from tc_tree_errors import HceTreeErrorsTest
from tc_tree_spill import HceTreeSpillTest

pyuvm.test()(HceTreeErrorsTest)
pyuvm.test()(HceTreeSpillTest)
