"""CTRL.ABORT swept over the restore of parts that run a core pass, while the slot's state
words stream to the core, and the parts after it.

Context store microarchitecture ("Abort of a part": a restore that is running drops its
response and every word not yet offered; "Bounded port hold": a restore streams its words at
the consumers' pace, the core taking the state words once its pass command is taken) and
programming model ("What a failed part does to the slot"): the part ends ST_ABORTED with its
slot as it was, the next restore of the slot starts from its first word, no bound checker
fires, and the parts after it are right. Shapes of tc_ctx_cut_rounds: update_chain (SHAKE128,
four OP_UPDATE parts of one rate block per session, on a partial block of 37 bytes, so that a
restore follows an aborted one at once, then OP_FINAL), update (one such OP_UPDATE per session)
and squeeze_keep (SHAKE256 OP_SQUEEZE with FLAG_KEEP_CTX of one rate block from position 100,
then an OP_SQUEEZE). The grid of tc_ctx_cut_sweep_base is replaced: every 2nd aclk cycle (3rd
at Datacenter-RoT, update_chain only) from the part's restore request to 24 cycles before its
end request (whose end window tc_ctx_abort_parts and tc_ctx_abort_squeeze sweep), then every
cycle within 6 of the grid points where the status changes.
"""

import hce_queue_model as qm
from tc_ctx_abort_parts import PARTIAL
from tc_ctx_abort_squeeze import SQZ_POS
from tc_ctx_cut_rounds import HceCtxCutRounds

END_GAP = 24                   # aclk cycles before the end request where the grid stops
CHAIN_ROUNDS = 4               # timed OP_UPDATE parts per session of the chained shape


class HceCtxAbortStreamTest(HceCtxCutRounds):
    """CTRL.ABORT while a restore's state words stream to the core."""

    max_cycles = 120_000
    GRID = {"secure_boot": (6, 2, None, 0), "datacenter_rot": (6, 3, None, 0)}

    def grid(self, rel):
        margin, sparse, _, _ = self.GRID[self.env.cfg.name]
        if "restore" not in rel or "end" not in rel:
            return [], set(), margin
        start = rel["restore"] + self.env.rng.randrange(sparse)
        return list(range(start, rel["end"] - END_GAP, sparse)), set(), margin

    async def sweep_body(self):
        env = self.env
        gen = env.gen
        slot = env.rng.randrange(env.cfg.num_ctx)
        name = qm.MODE_NAMES
        mode = qm.MODE_SHAKE128
        rate = qm.BLOCK_BYTES[mode]
        run, close = self.chained(
            slot, mode, CHAIN_ROUNDS,
            lambda ses: [ses.part(gen, qm.OP_INIT, self._bytes(rate + PARTIAL))],
            lambda: (qm.OP_UPDATE, self._bytes(rate), 0, 0),
            lambda ses: ses.part(gen, qm.OP_FINAL))
        await self.sweep(f"{name[mode]} OP_UPDATEs of a rate block, {CHAIN_ROUNDS} a session, in "
                         f"slot {slot}", run, close=close)
        if env.cfg.name in self.FIRST_ONLY:
            return
        await self.sweep(f"{name[mode]} OP_UPDATE of a rate block in slot {slot}",
                         self.update(slot, mode, PARTIAL))
        await self.sweep(f"{name[qm.MODE_SHAKE256]} OP_SQUEEZE with FLAG_KEEP_CTX of a rate "
                         f"block in slot {slot}", self.squeeze_keep(slot, qm.MODE_SHAKE256,
                                                                    SQZ_POS))
