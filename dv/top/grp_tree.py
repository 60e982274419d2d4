"""cocotb module: plain-form tree jobs: random trees, bad inputs, AXI errors, abort, node stack
spill and refill, and the RFC 8554 known answer from chain and tree jobs."""

import pyuvm

from tc_chain_lms import HceChainLmsTest
from tc_tree_abort import HceTreeAbortTest
from tc_tree_bad import HceTreeBadTest
from tc_tree_errors import HceTreeErrorsTest
from tc_tree_random import HceTreeRandomTest
from tc_tree_spill import HceTreeSpillTest

pyuvm.test()(HceTreeRandomTest)
pyuvm.test()(HceTreeBadTest)
pyuvm.test()(HceTreeErrorsTest)
pyuvm.test()(HceTreeSpillTest)
pyuvm.test()(HceTreeAbortTest)
pyuvm.test()(HceChainLmsTest)
