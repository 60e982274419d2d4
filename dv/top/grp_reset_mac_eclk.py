"""cocotb module: the eclk domain's reset alone under MAC traffic."""

import pyuvm

from tc_reset_mac_eclk import HceResetMacEclkTest

pyuvm.test()(HceResetMacEclkTest)
