"""cocotb module: independent tests of keyed MACs over both load paths, key reads, policy, locks
and access rules."""

import pyuvm

from tc_indep_key_mac import HceIndepKeyMacTest
from tc_indep_key_policy import HceIndepKeyPolicyTest

pyuvm.test()(HceIndepKeyMacTest)
pyuvm.test()(HceIndepKeyPolicyTest)
