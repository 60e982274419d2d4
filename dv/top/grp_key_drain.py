"""cocotb module: a zeroization's done report after the records of the jobs that used the key."""

import pyuvm

from tc_key_drain import HceKeyDrainTest

pyuvm.test()(HceKeyDrainTest)
