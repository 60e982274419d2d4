"""XOF sessions saved after a partial squeeze and squeezed further, against one long squeeze.

SHAKE128, SHAKE256, cSHAKE128 and cSHAKE256 sessions (random N and S) on every queue: an
OP_FINAL with FLAG_KEEP_CTX draws a first piece, then OP_SQUEEZE parts with FLAG_KEEP_CTX draw
pieces that end inside a rate block, exactly at its end, one byte past it and across several
blocks, and a last OP_SQUEEZE without the flag ends the session (programming model,
"Multi-part sessions", "Opcodes"). Between two parts of a session the other sessions of its
queue run, so that its state is saved to the slot and restored, not only kept in a core. The
pieces, joined, must equal one long output of the same length (hashlib, pycryptodome). After
the last part the slot is empty: an OP_SQUEEZE then ends with ST_CTX_INVALID, and so does an
OP_SQUEEZE of a session still in the ABSORB state, with no effect on it.
"""

import hce_queue_model as qm
from tc_ctx_base import HceCtxTestBase

MODES = qm.SHAKE_MODES + qm.CSHAKE_MODES
KEEP = 1 << qm.FLAG_KEEP_CTX


class HceCtxSqueezeTest(HceCtxTestBase):
    """Squeeze continuation after a saved partial squeeze."""

    max_cycles = 540_000
    modes = MODES

    async def make_keys(self):
        """Key slot -> key of the keyed sessions (none here)."""
        return {}

    def session_kwargs(self, mode, index, keys):
        n_str, s_str = self.random_strings(mode)
        return {"n_str": n_str, "s_str": s_str}

    def _pieces(self, rate):
        rng = self.env.rng
        first = rng.choice([1, rng.randint(1, rate - 1), rate - 1])
        pos = first
        sizes = []
        for kind in rng.sample(["inside", "end", "past", "across"], 4):
            left = rate - pos % rate
            if kind == "inside":
                size = rng.randint(1, left - 1) if left > 1 else 1
            elif kind == "end":
                size = left
            elif kind == "past":
                size = left + 1
            else:
                size = rng.randint(2, 3) * rate + rng.randint(0, rate - 1)
            sizes.append(size)
            pos += size
        return first, sizes

    async def seq_body(self):
        env = self.env
        cfg = env.cfg
        gen = env.gen
        rng = env.rng
        await self.prepare(latency=(0, 20), backpressure=0.05, ring_log2=5)
        count = min(cfg.num_ctx, 4 * cfg.num_queues)
        sessions = []
        keys = await self.make_keys()
        for i in range(count):
            mode = self.modes[i % len(self.modes)]
            ses = self.new_session(i, i % cfg.num_queues, mode,
                                   **self.session_kwargs(mode, i, keys))
            rate = qm.BLOCK_BYTES[mode]
            ses.part(gen, qm.OP_INIT, rng.randbytes(rng.randint(0, 2 * rate)))
            first, sizes = self._pieces(rate)
            ses.part(gen, qm.OP_FINAL, rng.randbytes(rng.randint(0, rate)), first, KEEP)
            for k, size in enumerate(sizes):
                ses.part(gen, qm.OP_SQUEEZE, b"", size, KEEP if k < len(sizes) - 1 else 0)
            sessions.append(ses)
        jobs = {q: [] for q in range(cfg.num_queues)}
        for q in range(cfg.num_queues):
            mine = [list(s.parts) for s in sessions if s.queue == q]
            while any(mine):
                for parts in mine:
                    if parts:
                        jobs[q].append(parts.pop(0))
        await self.submit_all(jobs)
        checked, unchecked = self.check_sessions(sessions)
        # The slots are empty now; a fresh session in the ABSORB state refuses OP_SQUEEZE.
        late = []
        for ses in sessions[:cfg.num_queues]:
            late.append((ses.queue, gen.session_part(qm.OP_SQUEEZE, ses.mode, ses.slot,
                                                     out_len=16)))
        fresh = self.new_session(sessions[0].slot, sessions[0].queue, qm.MODE_SHAKE256)
        fresh.part(gen, qm.OP_INIT, rng.randbytes(50))
        probe = gen.session_part(qm.OP_SQUEEZE, qm.MODE_SHAKE256, fresh.slot, out_len=16)
        fresh.part(gen, qm.OP_FINAL, rng.randbytes(20), 200)
        jobs = {q: [d for lq, d in late if lq == q] for q in range(cfg.num_queues)}
        jobs[fresh.queue] += [fresh.parts[0], probe, fresh.parts[1]]
        _, exps = await self.submit_all(jobs)
        invalid = sum(1 for e in exps if e.status == qm.ST_CTX_INVALID)
        self.require(invalid == len(late) + 1, f"the model gives {invalid} ST_CTX_INVALID "
                     f"parts, the specification {len(late) + 1}")
        checked2, _ = self.check_sessions([fresh])
        self.report(f"{self.get_type_name()} ({cfg.name}): {len(sessions)} XOF sessions with "
                    f"{sum(len(s.parts) for s in sessions)} parts; {checked + checked2} outputs "
                    f"checked against one long squeeze, {unchecked} with no library; "
                    f"{env.cpl_sb.summary()}")
