"""Zeroization of the key slot of an HMAC session, swept across each of its parts.

The sweep of tc_ctx_keyed_race_base with a zeroization (over the key port, or every third one
over the CSR path) of the session's key slot: an HMAC-SHA-256 session's OP_INIT (key fetch
and inner pass), OP_UPDATE (inner hash continued, the key slot held) and OP_FINAL (inner
padding, key fetched again, outer pass), and an HMAC-SHA-512 session's OP_FINAL. Per part: a
round with the zeroization done before the part is written (ST_KEY_CHANGED, or ST_KEY_EMPTY
for an OP_INIT), then the sweep's delays from the doorbell to past the part's record. Each
round loads a new key, opens a new session on context slot 0 and key slot 0 of queue 0, and
ends with the parts that read the slot after the raced one.
"""

import hce_queue_model as qm
from tc_ctx_keyed_race_base import ZEROIZE, HceCtxKeyedRaceBase


class HceCtxKeyedRaceZeroizeHmacTest(HceCtxKeyedRaceBase):
    """Zeroization across the parts of HMAC sessions."""

    max_cycles = 60_000
    POINTS = {"secure_boot": 3, "datacenter_rot": 2}
    ACTION = ZEROIZE
    SWEEPS = ((qm.MODE_SHA256, (qm.OP_INIT, qm.OP_UPDATE, qm.OP_FINAL)),
              (qm.MODE_SHA512, (qm.OP_FINAL,)))
