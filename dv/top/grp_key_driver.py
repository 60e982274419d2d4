"""cocotb module: the C driver run against the block through ctypes."""

import pyuvm

from tc_drv_cpl_fail import HceDrvCplFailTest
from tc_key_driver import HceKeyDriverTest

pyuvm.test()(HceKeyDriverTest)
pyuvm.test()(HceDrvCplFailTest)
