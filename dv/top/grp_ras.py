"""cocotb module: the RAS unit at the top level: registers, SECDED injection, parity
injection, bus errors, the error log, and the PERF lines of the RAS tests."""

import pyuvm

from tc_ras_axi import HceRasAxiTest
from tc_ras_inject import HceRasInjectTest
from tc_ras_log import HceRasLogTest
from tc_ras_parity import HceRasParityTest
from tc_ras_regs import HceRasRegsTest
from tc_ras_summary import HceRasSummaryTest

pyuvm.test()(HceRasRegsTest)
pyuvm.test()(HceRasInjectTest)
pyuvm.test()(HceRasParityTest)
pyuvm.test()(HceRasAxiTest)
pyuvm.test()(HceRasLogTest)
pyuvm.test()(HceRasSummaryTest)
