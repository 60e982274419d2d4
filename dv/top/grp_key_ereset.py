"""cocotb module: a key port operation in flight at a reset of the engine domain alone."""

import pyuvm

from tc_key_ereset import HceKeyEresetTest

pyuvm.test()(HceKeyEresetTest)
