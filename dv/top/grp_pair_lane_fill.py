"""cocotb module: the dual-lane SHA-256 rate with every lane filled, over seeded rounds."""

import pyuvm

from tc_pair_lane_fill import HcePairLaneFillTest

pyuvm.test()(HcePairLaneFillTest)
