"""cocotb module: scrubbing of the key store, the context store and the node stacks."""

import pyuvm

from tc_scrub_eclk_rams import HceScrubEclkRamsTest

pyuvm.test()(HceScrubEclkRamsTest)
