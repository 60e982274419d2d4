"""Queue disable swept cycle by cycle over the end of an OP_FINAL with FLAG_KEEP_CTX and of an
OP_UPDATE that runs a core pass.

Programming model ("Status codes": ST_ABORTED for a queue disabled while its job ran; "What a
failed part does to the slot") and framing unit microarchitecture ("Queue abort"): QCTRL.ENABLE
of the part's queue written 0 d aclk cycles after the doorbell, then 1 once QSTATUS.BUSY reads
0, ends the part ST_ABORTED with its slot as it was, or lets it complete ST_OK with its whole
effect. Shapes of tc_ctx_cut_rounds: final_keep (SHAKE128, OP_INIT of 200 bytes, OP_FINAL of
100 bytes with 138 output bytes, then OP_SQUEEZE) and update (SHAKE128 OP_UPDATE of one rate
block on a partial block of 37 bytes, then OP_FINAL), swept by tc_ctx_cut_sweep_base: every
6th cycle from the part's descriptor fetch to 8 past its record (a queue disable reaches a
part only while its pass runs, framing unit microarchitecture, "Queue abort"), then every cycle
within 12 of the context store end request and the first output write and of the grid points
where the status changes (at Datacenter-RoT, whose model is slower, the OP_FINAL only, every
10th cycle, within 6).
"""

import hce_queue_model as qm
from tc_ctx_abort_parts import PARTIAL
from tc_ctx_cut_rounds import HceCtxCutRounds
from tc_ctx_cut_sweep_base import CUT_QDISABLE


class HceCtxQdisableKeepTest(HceCtxCutRounds):
    """Queue disable over the end of OP_FINAL with FLAG_KEEP_CTX and of OP_UPDATE."""

    max_cycles = 250_000
    GRID = {"secure_boot": (12, 6, None, 8), "datacenter_rot": (6, 10, None, 8)}

    async def sweep_body(self):
        env = self.env
        slot = env.rng.randrange(env.cfg.num_ctx)
        mode = qm.MODE_SHAKE128
        shapes = ((f"{qm.MODE_NAMES[mode]} OP_FINAL with FLAG_KEEP_CTX in slot {slot}",
                   self.final_keep(slot, mode, 200, 100, 138)),
                  (f"{qm.MODE_NAMES[mode]} OP_UPDATE of a rate block in slot {slot}",
                   self.update(slot, mode, PARTIAL)))
        for what, run in self.shapes(shapes):
            await self.sweep(what, run, how=CUT_QDISABLE)
