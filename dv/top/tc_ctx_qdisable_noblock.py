"""Queue disable swept over an OP_UPDATE that absorbs no whole block: the status is ST_ABORTED
or ST_OK, never a field error, and the session's later digest is right.

Programming model ("Status codes": ST_ABORTED for a queue disabled while its job ran, and
ST_BAD_FIELD only for a descriptor field out of range; "What a failed part does to the slot")
and framing unit microarchitecture ("Queue abort": the cut's placeholder status is reported as
ST_ABORTED): QCTRL.ENABLE of the part's queue written 0 d aclk cycles after the doorbell, then
1 once QSTATUS.BUSY reads 0, ends the part ST_ABORTED with its slot as it was, or lets it
complete ST_OK with its whole effect. Shape update_nb of tc_ctx_cut_rounds without one-shot
jobs: SHAKE128 OP_INIT of 65 bytes and OP_UPDATE of 92 (157 < 168: no block), and SHA-256
OP_INIT of 10 bytes and OP_UPDATE of 40 (50 < 64); then the session's OP_UPDATE (0 to 300
bytes) and OP_FINAL (5 bytes), checked by the queue model and hashlib. Swept by
tc_ctx_cut_sweep_base: every 2nd cycle from the part's descriptor fetch to 10 cycles past its
record, then every cycle within 8 of the context store end request and of the grid points
where the status changes (at Datacenter-RoT the SHAKE128 session only, every 4th cycle and
within 6).
"""

import hce_queue_model as qm
from tc_ctx_abort_noblock_update import HceCtxAbortNoblockUpdateTest
from tc_ctx_cut_sweep_base import CUT_QDISABLE


class HceCtxQdisableNoblockTest(HceCtxAbortNoblockUpdateTest):
    """Queue disable over an OP_UPDATE with no core pass."""

    max_cycles = 300_000
    GRID = {"secure_boot": (8, 2, None, 10), "datacenter_rot": (6, 4, None, 10)}
    # (mode, OP_INIT bytes, OP_UPDATE bytes, OP_FINAL output bytes)
    SESSIONS = ((qm.MODE_SHAKE128, 65, 92, 32), (qm.MODE_SHA256, 10, 40, 0))
    SHOTS = False
    HOW = CUT_QDISABLE
