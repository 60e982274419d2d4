"""cocotb module: the capability registers against the specification's feature list."""

import pyuvm

from tc_cap_regs import HceCapRegsTest

pyuvm.test()(HceCapRegsTest)
