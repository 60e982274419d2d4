"""cocotb module: queue disable swept over an OP_UPDATE that runs no core pass."""

import pyuvm

from tc_ctx_qdisable_noblock import HceCtxQdisableNoblockTest

pyuvm.test()(HceCtxQdisableNoblockTest)
