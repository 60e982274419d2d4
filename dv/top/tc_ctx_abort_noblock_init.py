"""CTRL.ABORT swept over an OP_INIT of less than a block (no core pass), at every phase, then
one-shot jobs on every core and further parts of whichever session holds the slot.

Programming model ("Abort"; "What a failed part does to the slot": a failed OP_INIT leaves the
slot as it was) and context store microarchitecture ("Abort of a part"): the OP_INIT ends
ST_ABORTED with the slot still holding the absorbing session it held, or ST_OK with the new
session in it; no bound checker fires, and every later job is right. Shape init_nb of
tc_ctx_cut_rounds, over a slot that holds an absorbing session of the same mode (an OP_INIT of
0 to 300 bytes): SHA-512 OP_INIT of 100 bytes (less than its 128-byte block); after it, one
one-shot job per core and one more of other modes, then an OP_UPDATE (0 to 300 bytes) and an
OP_FINAL (5 bytes) of the session that holds the slot, checked by the queue model and hashlib.
Swept as the OP_UPDATE of tc_ctx_abort_noblock_update.
"""

import hce_queue_model as qm
from tc_ctx_abort_noblock_update import NOBLOCK_GRID
from tc_ctx_cut_rounds import HceCtxCutRounds

INIT_BYTES = 100
MODES = (qm.MODE_SHA512,)


class HceCtxAbortNoblockInitTest(HceCtxCutRounds):
    """CTRL.ABORT over an OP_INIT with no core pass, then one-shot jobs and more parts."""

    max_cycles = 150_000
    GRID = NOBLOCK_GRID

    async def sweep_body(self):
        env = self.env
        for mode in self.shapes(MODES):
            slot = env.rng.randrange(env.cfg.num_ctx)
            run = self.init_nb(slot, mode, INIT_BYTES, 0, shots=True)
            await self.sweep(f"{qm.MODE_NAMES[mode]} OP_INIT of {INIT_BYTES} bytes over an "
                             f"absorbing session in slot {slot}", run)
