"""Zeroization of the key slot of a KMAC or KMACXOF session, swept across each of its parts.

The sweep of tc_ctx_keyed_race_base with a zeroization (over the key port, or every third one
over the CSR path) of the session's key slot: KMAC128's OP_INIT (the key fetched for
bytepad(encode_string(K))), OP_UPDATE and OP_FINAL (the key slot held, no key bytes),
KMAC256's OP_INIT and OP_FINAL, and KMACXOF256's OP_INIT, OP_UPDATE, OP_FINAL with
FLAG_KEEP_CTX and OP_SQUEEZE across a rate block. Per part: a round with the zeroization done
before the part is written (ST_KEY_CHANGED, or ST_KEY_EMPTY for an OP_INIT), then the sweep's
delays from the doorbell to past the part's record. Each round loads a new key, opens a new
session on context slot 0 and key slot 0 of queue 0, and ends with the parts that read the
slot after the raced one.
"""

import hce_queue_model as qm
from tc_ctx_keyed_race_base import ZEROIZE, HceCtxKeyedRaceBase


class HceCtxKeyedRaceZeroizeKmacTest(HceCtxKeyedRaceBase):
    """Zeroization across the parts of KMAC and KMACXOF sessions."""

    max_cycles = 80_000
    POINTS = {"secure_boot": 3, "datacenter_rot": 1}
    ACTION = ZEROIZE
    SWEEPS = ((qm.MODE_KMAC128, (qm.OP_INIT, qm.OP_UPDATE, qm.OP_FINAL)),
              (qm.MODE_KMAC256, (qm.OP_INIT, qm.OP_FINAL)),
              (qm.MODE_KMACXOF256, (qm.OP_INIT, qm.OP_UPDATE, qm.OP_FINAL, qm.OP_SQUEEZE)))
