"""cocotb module: the CSR periphery's access rules, refusals, identification and locks."""

import pyuvm

from tc_csr_access import HceCsrAccessTest

pyuvm.test()(HceCsrAccessTest)
