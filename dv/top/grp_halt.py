"""cocotb module: the halt bound of HALT_ON_ERR for three error sources, and the halt on the
retire path's early error strobe."""

import pyuvm

from tc_halt_bound import HceHaltBoundTest
from tc_halt_strobe import HceHaltStrobeTest

pyuvm.test()(HceHaltBoundTest)
pyuvm.test()(HceHaltStrobeTest)
