"""cocotb module: performance counters against the queue model's counts of the same traffic."""

import pyuvm

from tc_csr_perf import HceCsrPerfTest
from tc_csr_perf_clear import HceCsrPerfClearTest

pyuvm.test()(HceCsrPerfTest)
pyuvm.test()(HceCsrPerfClearTest)
