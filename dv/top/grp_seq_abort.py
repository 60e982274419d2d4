"""cocotb module: CTRL.ABORT during chain and tree jobs on every queue, against the sequencer
model (a simulation of its own: its long jobs need a budget of their own at Datacenter-RoT)."""

import pyuvm

from tc_seq_abort import HceSeqAbortTest

pyuvm.test()(HceSeqAbortTest)
