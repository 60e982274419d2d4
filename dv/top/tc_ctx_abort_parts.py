"""CTRL.ABORT swept cycle by cycle over the end of OP_INIT, OP_UPDATE and OP_FINAL parts that
run a core pass.

Programming model ("Multi-part sessions", "What a failed part does to the slot", "Abort"): each
part ends ST_ABORTED with its slot as it was, or ST_OK with its whole effect, whatever the
cycle of the abort; the parts that follow show which (tc_ctx_cut_rounds, shapes with a core
pass):

* init: SHAKE128 OP_INIT of 200 bytes (one block and a partial one) over a slot that holds a
  SHAKE128 session in the squeeze state; then OP_FINAL with FLAG_KEEP_CTX of 40 bytes of
  whichever session the slot holds;
* final: SHA3-256 OP_FINAL without FLAG_KEEP_CTX (OP_INIT of 150 bytes, OP_FINAL of 100: one
  more block), then an OP_UPDATE probe (ST_CTX_INVALID after ST_OK) or the OP_FINAL again;
* update: SHAKE128 OP_UPDATE of one rate block on a session with a partial block of 37 bytes
  (OP_INIT of 205 bytes), then its OP_FINAL.

Each is swept by tc_ctx_cut_sweep_base over its calibrated end: every 6th cycle from 32 before
the context store end request (commit or clear) to 8 past the record, then every cycle within
12 of the end request and the first output write and of the grid points where the status
changes (at Datacenter-RoT every 8th cycle from 24 before the end request, within 6). Outputs
are checked by the queue model and against hashlib over each whole session. The OP_SQUEEZE
parts are swept by tc_ctx_abort_squeeze.
"""

import hce_queue_model as qm
from tc_ctx_cut_rounds import HceCtxCutRounds

PARTIAL = 37                   # bytes of the update shape's partial block


class HceCtxAbortPartsTest(HceCtxCutRounds):
    """CTRL.ABORT over the end of OP_INIT, OP_UPDATE and OP_FINAL with a core pass."""

    max_cycles = 180_000
    GRID = {"secure_boot": (12, 6, 32, 8), "datacenter_rot": (6, 8, 24, 8)}

    async def sweep_body(self):
        env = self.env
        slot = env.rng.randrange(env.cfg.num_ctx)
        sha128 = qm.MODE_SHAKE128
        name = qm.MODE_NAMES
        run, close = self.init(slot, sha128, 200, 40)
        await self.sweep(f"{name[sha128]} OP_INIT of 200 bytes over a squeezing session in slot "
                         f"{slot}", run, close=close)
        run = self.final(slot, qm.MODE_SHA3_256, 150, 100)
        await self.sweep(f"{name[qm.MODE_SHA3_256]} OP_FINAL in slot {slot}", run)
        run = self.update(slot, sha128, PARTIAL)
        await self.sweep(f"{name[sha128]} OP_UPDATE of a rate block in slot {slot}", run)
