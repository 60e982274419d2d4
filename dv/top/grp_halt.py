"""cocotb module: the halt bound of HALT_ON_ERR for three error sources."""

import pyuvm

from tc_halt_bound import HceHaltBoundTest

pyuvm.test()(HceHaltBoundTest)
