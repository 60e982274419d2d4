"""cocotb module: reset under traffic, then a clean run."""

import pyuvm

from tc_reset_traffic import HceResetTrafficTest

pyuvm.test()(HceResetTrafficTest)
