"""CTRL.ABORT swept over an OP_UPDATE that fills no whole block (no core pass), at every phase,
then one-shot jobs on every core and further parts of the session.

Programming model ("Abort": CTRL.ABORT ends every job running in the engines with ST_ABORTED;
"What a failed part does to the slot": ST_ABORTED leaves the slot as it was and the session
goes on as if the part had not been submitted) and context store microarchitecture ("Abort of
a part", by phase): the part ends ST_ABORTED with its slot unchanged, or ST_OK with its whole
effect, whatever the phase the abort finds (waiting, restore, replay of the partial block,
hand-over, the end without a core pass, the release or commit); no bound checker fires, and
every later job is right. Shape update_nb of tc_ctx_cut_rounds: SHAKE128 OP_INIT of 285 bytes
(117 left in the partial block), timed OP_UPDATE of 25 bytes (142 < 168); after it, one
one-shot job per core and one more of other modes, and the session's OP_UPDATE (0 to 300 bytes)
and OP_FINAL (5 bytes), checked by the queue model and hashlib. Swept by tc_ctx_cut_sweep_base:
every 4th cycle from the part's descriptor fetch to 6 cycles past its record, then every cycle
within 8 of the context store end request and of the grid points where the status changes
(at Datacenter-RoT, whose model is slower, every 8th cycle and within 6; there the cases of
tc_ctx_abort_noblock_init and tc_ctx_abort_noblock_squeeze sweep their first session only).
"""

import hce_queue_model as qm
from tc_ctx_cut_rounds import HceCtxCutRounds
from tc_ctx_cut_sweep_base import CUT_ABORT

# (mode, OP_INIT bytes, OP_UPDATE bytes, OP_FINAL output bytes)
SESSIONS = ((qm.MODE_SHAKE128, 285, 25, 32),)
NOBLOCK_GRID = {"secure_boot": (8, 4, None, 6), "datacenter_rot": (6, 8, None, 6)}


class HceCtxAbortNoblockUpdateTest(HceCtxCutRounds):
    """CTRL.ABORT over an OP_UPDATE with no core pass, then one-shot jobs and more parts."""

    max_cycles = 150_000
    GRID = NOBLOCK_GRID
    SESSIONS = SESSIONS
    SHOTS = True
    HOW = CUT_ABORT

    async def sweep_body(self):
        env = self.env
        for mode, init_len, upd_len, out_len in self.shapes(self.SESSIONS):
            slot = env.rng.randrange(env.cfg.num_ctx)
            run = self.update_nb(slot, mode, init_len, upd_len, out_len, shots=self.SHOTS)
            await self.sweep(f"{qm.MODE_NAMES[mode]} OP_UPDATE of {upd_len} bytes after an "
                             f"OP_INIT of {init_len} in slot {slot}", run, how=self.HOW)
