"""cocotb module: the engine domain's reset alone while a tree job spills or refills its node
stack, then trees that spill and hash jobs on the same queue and cores."""

import pyuvm

from tc_tree_spill_ereset_read import HceTreeSpillEresetReadTest
from tc_tree_spill_ereset_write import HceTreeSpillEresetWriteTest

pyuvm.test()(HceTreeSpillEresetWriteTest)
pyuvm.test()(HceTreeSpillEresetReadTest)
