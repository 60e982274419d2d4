"""cocotb module: independent test of one and two flipped bits in each aclk RAM and the error
log."""

import pyuvm

from tc_indep_ras_inject import HceIndepRasInjectTest

pyuvm.test()(HceIndepRasInjectTest)
