"""cocotb module: independent test of one and two flipped bits in each aclk RAM and parity group."""

import pyuvm

from tc_indep_ras_inject import HceIndepRasInjectTest

pyuvm.test()(HceIndepRasInjectTest)
