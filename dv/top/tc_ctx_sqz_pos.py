"""XOF squeeze continuation from a spread of saved positions of a rate block, end to end.

SHAKE128 and SHAKE256 sessions on every queue: an OP_FINAL with FLAG_KEEP_CTX writes p bytes
(p = 0: whole rate blocks), an OP_SQUEEZE with FLAG_KEEP_CTX continues from the saved position
p over one to three rate blocks, and an OP_SQUEEZE without the flag ends the session from where
that one stopped (programming model, "Multi-part sessions"). The positions p are a spread over
the rate block: both ends, every offset around the first and last 8-byte words and random
ones, so that most squeeze parts start off a word boundary and cross block ends. Sessions run
in rounds of at most the slot count; between two parts of a session the other sessions of its
queue run, so its state is saved and restored. Every part's output must be what one long
hashlib squeeze gives at its place (the write of each byte is checked, including the last).
"""

import hce_queue_model as qm
from tc_ctx_base import HceCtxTestBase

MODES = (qm.MODE_SHAKE128, qm.MODE_SHAKE256)
KEEP = 1 << qm.FLAG_KEEP_CTX


class HceCtxSqzPosTest(HceCtxTestBase):
    """Squeeze continuation from a spread of saved positions."""

    max_cycles = 1_500_000

    def _positions(self, rate):
        rng = self.env.rng
        fixed = [0, 1, 3, 7, 8, 9, 15, rate - 9, rate - 8, rate - 7, rate - 1]
        return fixed + rng.sample(range(rate), 3)

    async def seq_body(self):
        env = self.env
        cfg = env.cfg
        gen = env.gen
        rng = env.rng
        await self.prepare(latency=(0, 20), backpressure=0.05, ring_log2=5)
        plan = [(mode, pos) for mode in MODES for pos in self._positions(qm.BLOCK_BYTES[mode])]
        rng.shuffle(plan)
        count = min(cfg.num_ctx, 4 * cfg.num_queues)
        checked = parts = 0
        for start in range(0, len(plan), count):
            sessions = []
            for i, (mode, pos) in enumerate(plan[start:start + count]):
                rate = qm.BLOCK_BYTES[mode]
                ses = self.new_session(i, i % cfg.num_queues, mode)
                ses.part(gen, qm.OP_INIT, rng.randbytes(rng.randint(0, 2 * rate)))
                first = pos + rate * rng.randint(0, 1) if pos else rate
                ses.part(gen, qm.OP_FINAL, rng.randbytes(rng.randint(0, rate)), first, KEEP)
                second = rng.choice([rate - pos + 1, rate + rng.randint(1, rate),
                                     2 * rate + rng.randint(0, rate)])
                ses.part(gen, qm.OP_SQUEEZE, b"", second, KEEP)
                ses.part(gen, qm.OP_SQUEEZE, b"", rng.randint(1, 2 * rate), 0)
                sessions.append(ses)
            jobs = {q: [] for q in range(cfg.num_queues)}
            for q in range(cfg.num_queues):
                mine = [list(s.parts) for s in sessions if s.queue == q]
                while any(mine):
                    for queue_parts in mine:
                        if queue_parts:
                            jobs[q].append(queue_parts.pop(0))
            await self.submit_all(jobs)
            done, _ = self.check_sessions(sessions)
            checked += done
            parts += sum(len(s.parts) for s in sessions)
        self.report(f"{self.get_type_name()} ({cfg.name}): {len(plan)} SHAKE sessions, "
                    f"{parts} parts; {checked} checked against one long squeeze; "
                    f"{env.cpl_sb.summary()}")
