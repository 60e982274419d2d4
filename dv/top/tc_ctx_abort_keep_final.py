"""CTRL.ABORT swept cycle by cycle over the end of an OP_FINAL with FLAG_KEEP_CTX.

Programming model ("Multi-part sessions": OP_FINAL with FLAG_KEEP_CTX keeps the session in the
squeeze state at the position after the bytes written, and OP_SQUEEZE writes the next bytes of
the output; "What a failed part does to the slot"; "Abort"): the OP_FINAL ends ST_ABORTED with
its slot as it was (still absorbing: an OP_SQUEEZE probe ends ST_CTX_INVALID, and the OP_FINAL
written again gives the output of the session without the aborted part), or ST_OK with the
slot holding the squeeze state after its last byte (the OP_SQUEEZE that follows writes the
next bytes of the one long output). Sessions: SHAKE128 (OP_INIT of 200 bytes, OP_FINAL of 100
bytes with 138 output bytes), SHAKE256 (200, 100, 100) and cSHAKE256 with N and S (200, 100,
100), each swept by tc_ctx_cut_sweep_base over its calibrated end: every 4th cycle from 64
before the commit request to 8 past the record, then every cycle within 12 of the commit
request and the first output write and of the grid points where the status changes (at
Datacenter-RoT, whose model is slower, SHAKE128 only, every 6th cycle from 48 before the
commit request, within 8). Each OP_SQUEEZE output is checked by the queue model and against
hashlib (pycryptodome for cSHAKE256) over the whole session.
"""

import hce_queue_model as qm
from tc_ctx_cut_rounds import HceCtxCutRounds

# (mode, OP_INIT bytes, OP_FINAL bytes, OP_FINAL output bytes, N and S)
SESSIONS = ((qm.MODE_SHAKE128, 200, 100, 138, None),
            (qm.MODE_SHAKE256, 200, 100, 100, None),
            (qm.MODE_CSHAKE256, 200, 100, 100, (b"sweep", b"keep ctx at the end")))


class HceCtxAbortKeepFinalTest(HceCtxCutRounds):
    """CTRL.ABORT over the end of OP_FINAL with FLAG_KEEP_CTX, then OP_SQUEEZE."""

    max_cycles = 260_000
    GRID = {"secure_boot": (12, 4, 64, 8), "datacenter_rot": (8, 6, 48, 8)}

    async def sweep_body(self):
        env = self.env
        for mode, init_len, msg_len, out_len, strings in self.shapes(SESSIONS):
            slot = env.rng.randrange(env.cfg.num_ctx)
            run = self.final_keep(slot, mode, init_len, msg_len, out_len,
                                  strings or (b"", b""))
            await self.sweep(f"{qm.MODE_NAMES[mode]} OP_FINAL with FLAG_KEEP_CTX in slot "
                             f"{slot}", run)
