"""cocotb module: a long job on one lane while the other cores run short jobs."""

import pyuvm

from tc_lane_stall import HceLaneStallTest

pyuvm.test()(HceLaneStallTest)
