"""cocotb module: the aclk domain's reset alone with sessions, chains and MAC jobs in flight."""

import pyuvm

from tc_reset_mixed_aclk import HceResetMixedAclkTest

pyuvm.test()(HceResetMixedAclkTest)
