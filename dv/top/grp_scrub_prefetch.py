"""cocotb module: a double-bit error found by the prefetch buffer's scrubber."""

import pyuvm

from tc_scrub_prefetch_uncorr import HceScrubPrefetchUncorrTest

pyuvm.test()(HceScrubPrefetchUncorrTest)
