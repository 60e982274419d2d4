"""CTRL.ABORT swept cycle by cycle over the end of OP_SQUEEZE parts, with and without
FLAG_KEEP_CTX, that cross a rate block (a core pass).

Programming model ("Multi-part sessions": OP_SQUEEZE writes the next bytes of the output, with
FLAG_KEEP_CTX the session stays at the new position, without it the session ends; "What a
failed part does to the slot"; "Abort"): the OP_SQUEEZE ends ST_ABORTED with the session at its
position before the part, or ST_OK having moved it on or ended it. Shapes of
tc_ctx_cut_rounds:

* squeeze_keep: SHAKE256 OP_SQUEEZE with FLAG_KEEP_CTX of one rate block (136 bytes) from
  position 100 (OP_INIT of 68 bytes, OP_FINAL with FLAG_KEEP_CTX of 100 output bytes), then
  an OP_SQUEEZE without the flag;
* squeeze: SHAKE128 OP_SQUEEZE without FLAG_KEEP_CTX of one rate block (168 bytes) from
  position 100, then an OP_SQUEEZE (ST_CTX_INVALID after ST_OK: the session has ended).

Each is swept by tc_ctx_cut_sweep_base as the parts of tc_ctx_abort_parts (at Datacenter-RoT,
whose model is slower, squeeze_keep only), around the commit or clear request (the first
output write of a part that starts within a rate block precedes its pass). Outputs are checked
by the queue model and against hashlib over each whole session.
"""

import hce_queue_model as qm
from tc_ctx_abort_parts import HceCtxAbortPartsTest
from tc_ctx_cut_rounds import HceCtxCutRounds

SQZ_POS = 100                  # squeeze position before the timed part


class HceCtxAbortSqueezeTest(HceCtxCutRounds):
    """CTRL.ABORT over the end of OP_SQUEEZE with a core pass, with and without FLAG_KEEP_CTX."""

    max_cycles = 140_000
    GRID = HceCtxAbortPartsTest.GRID

    async def sweep_body(self):
        env = self.env
        slot = env.rng.randrange(env.cfg.num_ctx)
        name = qm.MODE_NAMES
        sha128 = qm.MODE_SHAKE128
        shapes = ((f"{name[qm.MODE_SHAKE256]} OP_SQUEEZE with FLAG_KEEP_CTX of a rate block in "
                   f"slot {slot}", self.squeeze_keep(slot, qm.MODE_SHAKE256, SQZ_POS)),
                  (f"{name[sha128]} OP_SQUEEZE of a rate block in slot {slot}",
                   self.squeeze(slot, sha128, SQZ_POS, qm.BLOCK_BYTES[sha128])))
        for what, run in self.shapes(shapes):
            await self.sweep(what, run)
