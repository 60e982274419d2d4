"""cocotb module: the injection cases whose RAM or parity register is not built yet."""

import pyuvm

from tc_ras_floor import HceRasFloorTest

pyuvm.test()(HceRasFloorTest)
