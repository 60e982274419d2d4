"""cocotb module: chain counter fields of every width at every offset."""

import pyuvm

from tc_chain_fields import HceChainFieldsTest

pyuvm.test()(HceChainFieldsTest)
