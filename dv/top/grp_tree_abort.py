"""cocotb module: CTRL.ABORT in the middle of tree jobs, and the same jobs run again."""

import pyuvm

from tc_tree_abort import HceTreeAbortTest

pyuvm.test()(HceTreeAbortTest)
