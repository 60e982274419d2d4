"""cocotb module: ST_STATE_PARITY detail against the error log, per core parity group."""

import pyuvm

from tc_parity_detail import HceParityDetailTest

pyuvm.test()(HceParityDetailTest)
