"""cocotb module: key users whose job identity an earlier job's record, not yet written, carries."""

import pyuvm

from tc_key_ident_reuse import HceKeyIdentReuseTest
from tc_key_ident_reuse_rounds import HceKeyIdentReuseRoundsTest

pyuvm.test()(HceKeyIdentReuseTest)
pyuvm.test()(HceKeyIdentReuseRoundsTest)
