"""cocotb module: the eclk domain's reset alone under traffic and during an open output."""

import pyuvm

from tc_eclk_reset_alone import HceEclkResetAloneTest
from tc_eclk_reset_output import HceEclkResetOutputTest

pyuvm.test()(HceEclkResetAloneTest)
pyuvm.test()(HceEclkResetOutputTest)
