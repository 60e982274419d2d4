"""cocotb module: zeroization at points taken from a MAC job's own bus traffic."""

import pyuvm

from tc_key_zeroize_points import HceKeyZeroizePointsTest

pyuvm.test()(HceKeyZeroizePointsTest)
