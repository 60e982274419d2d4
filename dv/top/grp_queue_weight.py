"""cocotb module: a queue's WEIGHT lowered and raised during its turn, two queues busy."""

import pyuvm

from tc_queue_weight import HceQueueWeightTest

pyuvm.test()(HceQueueWeightTest)
