"""cocotb module: every length within 9 bytes of a block or rate boundary, in every mode."""

import pyuvm

from tc_boundary_lengths import HceBoundaryLengthsTest

pyuvm.test()(HceBoundaryLengthsTest)
