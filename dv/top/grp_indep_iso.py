"""cocotb module: independent test of queue isolation (undrained completion ring) and the halt
bound."""

import pyuvm

from tc_indep_iso_ring import HceIndepIsoRingTest

pyuvm.test()(HceIndepIsoRingTest)
