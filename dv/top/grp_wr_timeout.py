"""cocotb module: write response time-outs, one after another and several at once, counted;
their log records."""

import pyuvm

from tc_wr_timeout_count import HceWrTimeoutCountTest
from tc_wr_timeout_log import HceWrTimeoutLogTest

pyuvm.test()(HceWrTimeoutCountTest)
pyuvm.test()(HceWrTimeoutLogTest)
