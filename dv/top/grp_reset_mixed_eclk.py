"""cocotb module: the eclk domain's reset alone with sessions, chains and MAC jobs in flight."""

import pyuvm

from tc_reset_mixed_eclk import HceResetMixedEclkTest

pyuvm.test()(HceResetMixedEclkTest)
