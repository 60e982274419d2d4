"""cocotb module: the aclk domain's reset alone under MAC traffic."""

import pyuvm

from tc_reset_mac_aclk import HceResetMacAclkTest

pyuvm.test()(HceResetMacAclkTest)
