"""cocotb module: plain-form chain jobs: random jobs, bad inputs, AXI errors, abort, a job that
joins the other lane's running chain, paired outputs under write backpressure, paired outputs
drained a beat at a time."""

import pyuvm

from tc_chain_abort import HceChainAbortTest
from tc_chain_bad import HceChainBadTest
from tc_chain_errors import HceChainErrorsTest
from tc_chain_lane_join import HceChainLaneJoinTest
from tc_chain_out_lock import HceChainOutputLockTest
from tc_chain_overlap import HceChainOverlapTest
from tc_chain_random import HceChainRandomTest

pyuvm.test()(HceChainRandomTest)
pyuvm.test()(HceChainBadTest)
pyuvm.test()(HceChainErrorsTest)
pyuvm.test()(HceChainAbortTest)
pyuvm.test()(HceChainLaneJoinTest)
pyuvm.test()(HceChainOverlapTest)
pyuvm.test()(HceChainOutputLockTest)
