"""CTRL.ABORT swept over an OP_CLEAR: its record says what happened to the slot.

Programming model ("Multi-part sessions": OP_CLEAR ends the session in its slot, whose state
is overwritten with zeros; "What a failed part does to the slot": ST_ABORTED leaves the slot
holding what it held; "Multi-part checks", C2: OP_SQUEEZE on a slot that holds no session ends
ST_CTX_INVALID): an OP_CLEAR that ends ST_OK has emptied the slot, and one that ends
ST_ABORTED has left it untouched. Shape clear of tc_ctx_cut_rounds on the last slot: SHAKE128
OP_INIT of 80 bytes, OP_FINAL of 17 bytes with 56 output bytes and FLAG_KEEP_CTX, the timed
OP_CLEAR, then an OP_SQUEEZE of 64 bytes: ST_CTX_INVALID after an ST_OK OP_CLEAR, the next 64
bytes of the SHAKE128 output (hashlib) after an ST_ABORTED one. Swept by tc_ctx_cut_sweep_base
at every cycle from the OP_CLEAR's descriptor fetch to 8 cycles past its record (at
Datacenter-RoT every 2nd cycle, then every cycle within 8 of the clear request and of the
grid points where the status changes).
"""

import hce_queue_model as qm
from tc_ctx_cut_rounds import HceCtxCutRounds


class HceCtxAbortClearTest(HceCtxCutRounds):
    """CTRL.ABORT over OP_CLEAR, then OP_SQUEEZE."""

    max_cycles = 250_000
    GRID = {"secure_boot": (8, 1, None, 8), "datacenter_rot": (8, 2, None, 8)}

    async def sweep_body(self):
        env = self.env
        slot = env.cfg.num_ctx - 1
        mode = qm.MODE_SHAKE128
        run = self.clear(slot, mode, 80, 17, 56)
        await self.sweep(f"{qm.MODE_NAMES[mode]} OP_CLEAR of a squeezing session in slot {slot}",
                         run)
