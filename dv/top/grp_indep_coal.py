"""cocotb module: independent test of interrupt coalescing by count and time-out."""

import pyuvm

from tc_indep_coal import HceIndepCoalTest

pyuvm.test()(HceIndepCoalTest)
