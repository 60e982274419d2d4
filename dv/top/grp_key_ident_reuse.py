"""cocotb module: a key user whose job identity an earlier job in its engine still holds."""

import pyuvm

from tc_key_ident_reuse import HceKeyIdentReuseTest

pyuvm.test()(HceKeyIdentReuseTest)
