"""cocotb module: a zeroization, a key reload and CTRL.ABORT racing the parts of keyed
sessions."""

import pyuvm

from tc_ctx_keyed_race_abort import HceCtxKeyedRaceAbortTest
from tc_ctx_keyed_race_other import HceCtxKeyedRaceOtherTest
from tc_ctx_keyed_race_reload import HceCtxKeyedRaceReloadTest
from tc_ctx_keyed_race_zeroize_hmac import HceCtxKeyedRaceZeroizeHmacTest
from tc_ctx_keyed_race_zeroize_kmac import HceCtxKeyedRaceZeroizeKmacTest

pyuvm.test()(HceCtxKeyedRaceZeroizeHmacTest)
pyuvm.test()(HceCtxKeyedRaceZeroizeKmacTest)
pyuvm.test()(HceCtxKeyedRaceReloadTest)
pyuvm.test()(HceCtxKeyedRaceAbortTest)
pyuvm.test()(HceCtxKeyedRaceOtherTest)
