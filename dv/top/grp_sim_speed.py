"""cocotb module: aclk cycles per CPU second of the top-level model (PERF, no limit)."""

import pyuvm

from tc_sim_speed import HceSimSpeedTest

pyuvm.test()(HceSimSpeedTest)
