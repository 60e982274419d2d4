"""cocotb module: write stress and beat offsets behind subordinates whose AWREADY waits for W,
or lags it."""

import pyuvm

from tc_buffer_offsets_w_early import HceBufferOffsetsWEarlyTest
from tc_write_stress_aw_waits_w import HceWriteStressAwWaitsWTest

pyuvm.test()(HceWriteStressAwWaitsWTest)
pyuvm.test()(HceBufferOffsetsWEarlyTest)
