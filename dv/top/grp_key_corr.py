"""cocotb module: one flipped bit in the key store on a load and on a fetch."""

import pyuvm

from tc_key_corr import HceKeyCorrTest

pyuvm.test()(HceKeyCorrTest)
