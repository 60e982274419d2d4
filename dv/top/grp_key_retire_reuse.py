"""cocotb module: a zeroization's done report against two jobs of one job identity, the second
written into the ring position before the first job's record."""

import pyuvm

from tc_key_retire_reuse import HceKeyRetireReuseTest

pyuvm.test()(HceKeyRetireReuseTest)
