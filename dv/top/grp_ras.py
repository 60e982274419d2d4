"""cocotb module: the RAS unit at the top level: registers, SECDED injection (the aclk RAMs,
the context store and the node stack), parity injection, bus errors, the error log, write and
read response time-outs, scrubbing of the prefetch buffer, and the PERF lines of the RAS
tests."""

import pyuvm

from tc_ras_axi import HceRasAxiTest
from tc_ras_floor import HceRasFloorTest
from tc_ras_inject import HceRasInjectTest
from tc_ras_log import HceRasLogTest
from tc_ras_parity import HceRasParityTest
from tc_ras_rd_timeout import HceRasRdTimeoutTest
from tc_ras_regs import HceRasRegsTest
from tc_ras_scrub import HceRasScrubTest
from tc_ras_summary import HceRasSummaryTest
from tc_ras_timeout import HceRasTimeoutTest

pyuvm.test()(HceRasRegsTest)
pyuvm.test()(HceRasInjectTest)
pyuvm.test()(HceRasParityTest)
pyuvm.test()(HceRasAxiTest)
pyuvm.test()(HceRasLogTest)
pyuvm.test()(HceRasTimeoutTest)
pyuvm.test()(HceRasRdTimeoutTest)
pyuvm.test()(HceRasScrubTest)
pyuvm.test()(HceRasFloorTest)
pyuvm.test()(HceRasSummaryTest)
