"""cocotb module: a double-bit error in an idle key slot found by the key store's scrubber;
the failed fetch's detail."""

import pyuvm

from tc_key_scrub_detail import HceKeyScrubDetailTest
from tc_key_scrub_uncorr import HceKeyScrubUncorrTest

pyuvm.test()(HceKeyScrubUncorrTest)
pyuvm.test()(HceKeyScrubDetailTest)
