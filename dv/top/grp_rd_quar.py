"""cocotb module: read bursts that stop part-way and are quarantined, one slot and the whole
quarantine room of one client, with jobs of other lanes and queues behind them."""

import pyuvm

from tc_rd_quar_one import HceRdQuarOneTest
from tc_rd_quar_room import HceRdQuarRoomTest

pyuvm.test()(HceRdQuarOneTest)
pyuvm.test()(HceRdQuarRoomTest)
