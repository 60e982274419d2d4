"""cocotb module: plain-form tree jobs: random trees and bad inputs. The tree cases that run
long trees to the end are groups of their own, each with its own cycle budget: grp_tree_spill
(AXI errors on the node stack's spill and refill, and the spill case), grp_tree_abort (abort)
and grp_tree_lms (the RFC 8554 known answer from chain and tree jobs)."""

import pyuvm

from tc_tree_bad import HceTreeBadTest
from tc_tree_random import HceTreeRandomTest

pyuvm.test()(HceTreeRandomTest)
pyuvm.test()(HceTreeBadTest)
