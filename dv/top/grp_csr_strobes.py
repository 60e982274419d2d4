"""cocotb module: partial-strobe writes to every writable register."""

import pyuvm

from tc_csr_strobes import HceCsrStrobesTest

pyuvm.test()(HceCsrStrobesTest)
