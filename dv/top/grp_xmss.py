"""cocotb module: chain and tree jobs in the XMSS form."""

import pyuvm

from tc_chain_xmss import HceChainXmssTest
from tc_tree_xmss import HceTreeXmssTest

pyuvm.test()(HceChainXmssTest)
pyuvm.test()(HceTreeXmssTest)
