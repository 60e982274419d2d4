"""cocotb module: random traffic behind subordinates whose AWREADY waits for W, or lags it."""

import pyuvm

from tc_traffic_aw_waits_w import HceTrafficAwWaitsWTest
from tc_traffic_w_early import HceTrafficWEarlyTest

pyuvm.test()(HceTrafficAwWaitsWTest)
pyuvm.test()(HceTrafficWEarlyTest)
