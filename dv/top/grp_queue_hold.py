"""cocotb module: a fenced queue and a context-stalled queue beside running queues."""

import pyuvm

from tc_queue_hold import HceQueueHoldTest

pyuvm.test()(HceQueueHoldTest)
