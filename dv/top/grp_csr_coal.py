"""cocotb module: interrupt coalescing per completion queue (count, time-out and error rules)."""

import pyuvm

from tc_csr_coal import HceCsrCoalTest

pyuvm.test()(HceCsrCoalTest)
