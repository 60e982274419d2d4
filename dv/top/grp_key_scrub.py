"""cocotb module: a double-bit error in an idle key slot found by the key store's scrubber."""

import pyuvm

from tc_key_scrub_uncorr import HceKeyScrubUncorrTest

pyuvm.test()(HceKeyScrubUncorrTest)
