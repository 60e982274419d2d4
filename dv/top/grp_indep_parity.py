"""cocotb module: independent test of parity injection in every core parity group."""

import pyuvm

from tc_indep_parity_inject import HceIndepParityInjectTest

pyuvm.test()(HceIndepParityInjectTest)
