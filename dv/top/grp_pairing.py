"""cocotb module: dual-lane pairing corner cases, mixed modes, FLAG_NO_PAIR and FENCE."""

import pyuvm

from tc_fence import HceFenceTest
from tc_pair_abort import HcePairAbortTest
from tc_pair_disable import HcePairDisableTest
from tc_pair_disable_behind import HcePairDisableBehindTest
from tc_pair_no_pair import HcePairNoPairTest
from tc_pair_poison import HcePairPoisonTest
from tc_pair_random import HcePairRandomTest
from tc_pair_sha224 import HcePairSha224Test
from tc_pair_spill import HcePairSpillTest

pyuvm.test()(HcePairPoisonTest)
pyuvm.test()(HcePairDisableTest)
pyuvm.test()(HcePairDisableBehindTest)
pyuvm.test()(HcePairAbortTest)
pyuvm.test()(HcePairSpillTest)
pyuvm.test()(HcePairSha224Test)
pyuvm.test()(HcePairNoPairTest)
pyuvm.test()(HcePairRandomTest)
pyuvm.test()(HceFenceTest)
