"""A key reload of the key slot of a keyed session, between its parts and swept across them.

The sweep of tc_ctx_keyed_race_base with a LOAD of a new key into the session's key slot
(over the key port, or every third one over the CSR path; key store microarchitecture,
"Operations": a LOAD zeroizes the slot first and advances its load count once) over an
HMAC-SHA-256 session's OP_INIT, OP_UPDATE and OP_FINAL and a KMAC128 session's OP_INIT and
OP_UPDATE. The round with the reload done before the part is written is the reload between
parts: an OP_UPDATE or OP_FINAL then ends ST_KEY_CHANGED (check C3) and the session is
empty; an OP_INIT takes the new key and its session ends with the new key's one-shot result.
A raced OP_INIT that ends ST_OK after the reload's done report took the new key and goes on
with it; one that ended ST_OK before took the old one.
"""

import hce_queue_model as qm
from tc_ctx_keyed_race_base import RELOAD, HceCtxKeyedRaceBase


class HceCtxKeyedRaceReloadTest(HceCtxKeyedRaceBase):
    """Key reloads between and across the parts of keyed sessions."""

    max_cycles = 60_000
    POINTS = {"secure_boot": 2, "datacenter_rot": 1}
    ACTION = RELOAD
    SWEEPS = ((qm.MODE_SHA256, (qm.OP_INIT, qm.OP_UPDATE, qm.OP_FINAL)),
              (qm.MODE_KMAC128, (qm.OP_INIT, qm.OP_UPDATE)))
