"""cocotb module: the key store with eclk 16 times slower than aclk: records that need no engine
accepted faster than eclk, MAC jobs on two key slots and zeroizations racing queued MAC jobs;
CTRL.ABORT of a MAC job swept over the cycles after its key response with the acceptance
crossing full."""

import pyuvm

from tc_key_abort_accept import HceKeyAbortAcceptTest
from tc_key_slow_eclk import HceKeySlowEclkTest

pyuvm.test()(HceKeySlowEclkTest)
pyuvm.test()(HceKeyAbortAcceptTest)
