"""cocotb module: chain and tree jobs end to end against the sequencer model (CTRL.ABORT during
them: grp_seq_abort)."""

import pyuvm

from tc_seq_errors import HceSeqErrorsTest
from tc_seq_smoke import HceSeqSmokeTest

pyuvm.test()(HceSeqSmokeTest)
pyuvm.test()(HceSeqErrorsTest)
