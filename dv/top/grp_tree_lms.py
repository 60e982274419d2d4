"""cocotb module: the RFC 8554 known answer from chain and tree jobs."""

import pyuvm

from tc_chain_lms import HceChainLmsTest

pyuvm.test()(HceChainLmsTest)
