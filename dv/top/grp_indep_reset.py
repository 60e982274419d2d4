"""cocotb module: independent tests of a reset of the engine domain alone and of the bus domain
alone under traffic."""

import pyuvm

from tc_indep_reset_aclk import HceIndepResetAclkTest
from tc_indep_reset_eclk import HceIndepResetEclkTest

pyuvm.test()(HceIndepResetEclkTest)
pyuvm.test()(HceIndepResetAclkTest)
