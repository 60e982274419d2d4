"""cocotb module: the RAS unit at the top level: registers, SECDED injection, parity
injection, bus errors, the error log, write response time-outs, and the PERF lines of the RAS tests."""

import pyuvm

from tc_ras_axi import HceRasAxiTest
from tc_ras_inject import HceRasInjectTest
from tc_ras_log import HceRasLogTest
from tc_ras_parity import HceRasParityTest
from tc_ras_regs import HceRasRegsTest
from tc_ras_summary import HceRasSummaryTest
from tc_ras_timeout import HceRasTimeoutTest

pyuvm.test()(HceRasRegsTest)
pyuvm.test()(HceRasInjectTest)
pyuvm.test()(HceRasParityTest)
pyuvm.test()(HceRasAxiTest)
pyuvm.test()(HceRasLogTest)
pyuvm.test()(HceRasTimeoutTest)
pyuvm.test()(HceRasSummaryTest)
