"""cocotb module: one record per descriptor over many passes of small rings."""

import pyuvm

from tc_iso_ring_long import HceIsoRingLongTest

pyuvm.test()(HceIsoRingLongTest)
