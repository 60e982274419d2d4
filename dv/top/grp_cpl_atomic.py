"""cocotb module: completion records read by phase polling, and failed record writes."""

import pyuvm

from tc_cpl_atomic import HceCplAtomicTest
from tc_cpl_fail_recover import HceCplFailRecoverTest

pyuvm.test()(HceCplAtomicTest)
pyuvm.test()(HceCplFailRecoverTest)
