"""cocotb module: the 64-byte SHA-256 latency measurement."""

import pyuvm

from tc_latency import HceLatencyTest

pyuvm.test()(HceLatencyTest)
