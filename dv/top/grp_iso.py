"""cocotb module: queue isolation (undrained and one-entry completion rings, refused writes)."""

import pyuvm

from tc_iso_cq_stall import HceIsoCqStallTest
from tc_iso_cq_size1 import HceIsoCqSize1Test
from tc_iso_cfg_refused import HceIsoCfgRefusedTest

pyuvm.test()(HceIsoCqStallTest)
pyuvm.test()(HceIsoCqSize1Test)
pyuvm.test()(HceIsoCfgRefusedTest)
