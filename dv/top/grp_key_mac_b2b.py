"""cocotb module: doorbell to last record of back-to-back HMAC-SHA-256 jobs on one queue."""

import pyuvm

from tc_key_mac_b2b import HceKeyMacB2bTest

pyuvm.test()(HceKeyMacB2bTest)
