"""cocotb module: random traffic on every queue and ring wrap-around."""

import pyuvm

from tc_random_traffic import HceRandomTrafficTest
from tc_ring_wrap import HceRingWrapTest

pyuvm.test()(HceRandomTrafficTest)
pyuvm.test()(HceRingWrapTest)
