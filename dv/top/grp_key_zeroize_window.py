"""cocotb module: zeroization of short MAC jobs with jobs queued behind them."""

import pyuvm

from tc_key_zeroize_window import HceKeyZeroizeWindowTest

pyuvm.test()(HceKeyZeroizeWindowTest)
