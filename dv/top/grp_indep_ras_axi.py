"""cocotb module: independent test of every AXI error phase, response time-outs and the error
log overflowing."""

import pyuvm

from tc_indep_ras_axi import HceIndepRasAxiTest

pyuvm.test()(HceIndepRasAxiTest)
