"""cocotb module: the pairing rate of sixteen queued SHA-256 jobs over eight random rounds."""

import pyuvm

from tc_pair_rate_seeds import HcePairRateSeedsTest

pyuvm.test()(HcePairRateSeedsTest)
