"""cocotb module: independent test of zeroization at random points of keyed jobs."""

import pyuvm

from tc_indep_key_zeroize import HceIndepKeyZeroizeTest

pyuvm.test()(HceIndepKeyZeroizeTest)
