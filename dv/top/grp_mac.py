"""cocotb module: HMAC and KMAC with keys from the key port."""

import pyuvm

from tc_mac import HceMacTest

pyuvm.test()(HceMacTest)
