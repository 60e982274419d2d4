"""cocotb module: chain jobs end to end against the sequencer model."""

import pyuvm

from tc_seq_smoke import HceSeqSmokeTest

pyuvm.test()(HceSeqSmokeTest)
