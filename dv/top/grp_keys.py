"""cocotb module: the key store at the top level: keyed MACs, zeroization, refusals, locks."""

import pyuvm

from tc_key_abort import HceKeyAbortTest
from tc_key_admin import HceKeyAdminTest
from tc_key_mac import HceKeyMacTest
from tc_key_reset import HceKeyResetTest
from tc_key_zeroize import HceKeyZeroizeTest

pyuvm.test()(HceKeyMacTest)
pyuvm.test()(HceKeyZeroizeTest)
pyuvm.test()(HceKeyAdminTest)
pyuvm.test()(HceKeyResetTest)
pyuvm.test()(HceKeyAbortTest)
