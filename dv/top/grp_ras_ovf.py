"""cocotb module: aclk 512 times slower than eclk, so that the key store's scrub reports find
their crossing full: every report logged or counted in ERRLOG_STATUS.OVF_COUNT."""

import pyuvm

from tc_ras_ovf_cross import HceRasOvfCrossTest

pyuvm.test()(HceRasOvfCrossTest)
