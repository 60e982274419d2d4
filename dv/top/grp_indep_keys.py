"""cocotb module: independent tests of keyed MACs over both load paths, key reads, policy, locks,
access rules and interrupt coalescing."""

import pyuvm

from tc_indep_coal import HceIndepCoalTest
from tc_indep_key_mac import HceIndepKeyMacTest
from tc_indep_key_policy import HceIndepKeyPolicyTest

pyuvm.test()(HceIndepKeyMacTest)
pyuvm.test()(HceIndepKeyPolicyTest)
pyuvm.test()(HceIndepCoalTest)
