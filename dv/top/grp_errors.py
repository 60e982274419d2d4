"""cocotb module: malformed descriptors, AXI errors, halt-on-error and restart."""

import pyuvm

from tc_axi_errors import HceAxiErrorsTest
from tc_halt_restart import HceHaltRestartTest
from tc_malformed import HceMalformedTest

pyuvm.test()(HceMalformedTest)
pyuvm.test()(HceAxiErrorsTest)
pyuvm.test()(HceHaltRestartTest)
