"""cocotb module: end-to-end smoke tests, the register map and rings at high bases."""

import pyuvm

from tc_csr_map import HceCsrMapTest
from tc_ring_base import HceRingBaseTest
from tc_smoke_sha256 import HceSmokeSha256Test
from tc_smoke_sha3_256 import HceSmokeSha3Test

pyuvm.test()(HceSmokeSha256Test)
pyuvm.test()(HceSmokeSha3Test)
pyuvm.test()(HceCsrMapTest)
pyuvm.test()(HceRingBaseTest)
