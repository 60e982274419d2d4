"""cocotb module: RAS injections armed across a reset of one domain alone."""

import pyuvm

from tc_ras_arm_ereset import HceRasArmEresetTest
from tc_ras_arm_reset_par import HceRasArmResetParTest
from tc_ras_arm_reset_ram import HceRasArmResetRamTest

pyuvm.test()(HceRasArmResetParTest)
pyuvm.test()(HceRasArmResetRamTest)
pyuvm.test()(HceRasArmEresetTest)
