"""cocotb module: write response time-outs, one after another and several at once, counted;
their log records; and the count's start at the later of a burst's AW and last W handshakes
(AW taken after the time-out, AW taken at once with the B late, AW taken part of the time-out
after the W with the B late)."""

import pyuvm

from tc_wr_timeout_aw_late import HceWrTimeoutAwLateTest
from tc_wr_timeout_aw_part import HceWrTimeoutAwPartTest
from tc_wr_timeout_b_late import HceWrTimeoutBLateTest
from tc_wr_timeout_count import HceWrTimeoutCountTest
from tc_wr_timeout_log import HceWrTimeoutLogTest

pyuvm.test()(HceWrTimeoutCountTest)
pyuvm.test()(HceWrTimeoutLogTest)
pyuvm.test()(HceWrTimeoutAwLateTest)
pyuvm.test()(HceWrTimeoutBLateTest)
pyuvm.test()(HceWrTimeoutAwPartTest)
