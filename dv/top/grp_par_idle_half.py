"""cocotb module: chaining-register parity injected into the half of one job lane, taken by a
split SHA-256 tree (lower and upper half) and by a lane job that joins a running lane."""

import pyuvm

from tc_par_idle_half_join import HceParIdleHalfJoinTest
from tc_par_idle_half_tree_high import HceParIdleHalfTreeHighTest
from tc_par_idle_half_tree_low import HceParIdleHalfTreeLowTest

pyuvm.test()(HceParIdleHalfTreeLowTest)
pyuvm.test()(HceParIdleHalfTreeHighTest)
pyuvm.test()(HceParIdleHalfJoinTest)
