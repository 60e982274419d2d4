"""cocotb module: random traffic, boundary lengths and ring wrap-around."""

import pyuvm

from tc_boundary_lengths import HceBoundaryLengthsTest
from tc_random_traffic import HceRandomTrafficTest
from tc_ring_wrap import HceRingWrapTest

pyuvm.test()(HceRandomTrafficTest)
pyuvm.test()(HceBoundaryLengthsTest)
pyuvm.test()(HceRingWrapTest)
