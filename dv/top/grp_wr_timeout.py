"""cocotb module: write response time-outs, one after another and several at once, counted."""

import pyuvm

from tc_wr_timeout_count import HceWrTimeoutCountTest

pyuvm.test()(HceWrTimeoutCountTest)
