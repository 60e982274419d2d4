"""cocotb module: the 64-byte SHA-256 latency and the four-job SHAKE256 read bandwidth."""

import pyuvm

from tc_latency import HceLatencyTest
from tc_read_bandwidth import HceReadBandwidthTest

pyuvm.test()(HceLatencyTest)
pyuvm.test()(HceReadBandwidthTest)
