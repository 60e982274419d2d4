"""cocotb module: the C driver run against the block through ctypes."""

import pyuvm

from tc_key_driver import HceKeyDriverTest

pyuvm.test()(HceKeyDriverTest)
