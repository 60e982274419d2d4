"""cocotb module: independent test of a reset of the engine domain alone under traffic."""

import pyuvm

from tc_indep_reset_eclk import HceIndepResetEclkTest

pyuvm.test()(HceIndepResetEclkTest)
