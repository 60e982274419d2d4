"""CTRL.ABORT swept over an OP_SQUEEZE within the current rate block (no core pass), at every
phase, then one-shot jobs on every core and the session's next OP_SQUEEZE.

Programming model ("Multi-part sessions", "Abort", "What a failed part does to the slot") and
context store microarchitecture ("Abort of a part"): the OP_SQUEEZE ends ST_ABORTED with the
session still at the position before it, or ST_OK having moved it on (with FLAG_KEEP_CTX) or
ended it (without); no bound checker fires, and every later job is right. Shape squeeze_nb of
tc_ctx_cut_rounds: OP_INIT of 0 to 300 bytes, OP_FINAL with FLAG_KEEP_CTX of 40 output bytes,
timed OP_SQUEEZE of 50 bytes (position 90, inside the rate block): SHAKE256 with FLAG_KEEP_CTX
and SHAKE128 without; after each, one one-shot job per core and one more of other modes, then
an OP_SQUEEZE of 64 bytes (ST_CTX_INVALID after an ST_OK part without the flag), checked by the
queue model and hashlib. Swept as the OP_UPDATE of tc_ctx_abort_noblock_update.
"""

import hce_queue_model as qm
from tc_ctx_abort_noblock_update import NOBLOCK_GRID
from tc_ctx_cut_rounds import HceCtxCutRounds

FINAL_OUT = 40
SQUEEZE_OUT = 50
# (mode, FLAG_KEEP_CTX on the timed OP_SQUEEZE)
SESSIONS = ((qm.MODE_SHAKE256, True), (qm.MODE_SHAKE128, False))


class HceCtxAbortNoblockSqueezeTest(HceCtxCutRounds):
    """CTRL.ABORT over an OP_SQUEEZE with no core pass, then one-shot jobs and the next one."""

    max_cycles = 300_000
    GRID = NOBLOCK_GRID

    async def sweep_body(self):
        env = self.env
        for mode, keep in self.shapes(SESSIONS):
            slot = env.rng.randrange(env.cfg.num_ctx)
            run = self.squeeze(slot, mode, FINAL_OUT, SQUEEZE_OUT, keep=keep, shots=True)
            await self.sweep(f"{qm.MODE_NAMES[mode]} OP_SQUEEZE of {SQUEEZE_OUT} bytes from "
                             f"position {FINAL_OUT} {'with' if keep else 'without'} "
                             f"FLAG_KEEP_CTX in slot {slot}", run)
