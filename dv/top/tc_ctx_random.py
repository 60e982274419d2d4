"""64 interleaved sessions on every queue with random part sizes, against one-shot results.

The specification's acceptance for multi-part sessions (programming model, "Multi-part
sessions"): 64 sessions, session i on context slot i modulo the configuration's slot count
(64 at Datacenter-RoT; 4 at Secure-boot, where each slot runs 16 sessions one after another)
and on queue slot modulo the queue count, so that each slot stays on one queue. The modes go
round every unkeyed mode: the six SHA-2 modes, the four SHA-3 modes, SHAKE128/256 and
cSHAKE128/256 with random N and S (keyed sessions: tc_ctx_keyed). Each session has an OP_INIT
with a message, 0 to 5 OP_UPDATE parts and an OP_FINAL with a message; part sizes are drawn
from 0 bytes, 1 byte, every size from 1 to a block or rate (so that part edges fall at random
positions within a block), one block and a byte either side, and a few of 2 to 5 KiB. XOF
sessions draw random output lengths; some end with FLAG_KEEP_CTX and one or two OP_SQUEEZE
parts. The parts of all sessions of a queue are interleaved at random, keeping each session's
order. Random memory latency and AXI backpressure.

Each part's record and output come from the context model; each session's output from the
libraries (tc_ctx_base). The report gives the number of distinct (block size, position within
the block) part edges reached.
"""

import hce_queue_model as qm
from tc_ctx_base import HceCtxTestBase

SESSIONS = 64
MODES = qm.SHA2_MODES + qm.SHA3_MODES + qm.SHAKE_MODES + qm.CSHAKE_MODES


class HceCtxRandomTest(HceCtxTestBase):
    """64 interleaved unkeyed sessions."""

    max_cycles = 540_000
    modes = MODES

    def chunk(self, mode):
        rng = self.env.rng
        bb = qm.BLOCK_BYTES[mode]
        r = rng.random()
        if r < 0.15:
            return 0
        if r < 0.25:
            return 1
        if r < 0.7:
            return rng.randint(1, bb)
        if r < 0.9:
            return bb + rng.choice([-1, 0, 1])
        if r < 0.96:
            return rng.randint(0, 400)
        return rng.randint(2048, 5120)

    async def make_keys(self):
        """Keys of keyed sessions (none here): slot -> key."""
        return {}

    def session_kwargs(self, mode, index, keys):
        n_str, s_str = self.random_strings(mode)
        return {"n_str": n_str, "s_str": s_str}

    async def seq_body(self):
        env = self.env
        cfg = env.cfg
        gen = env.gen
        rng = env.rng
        await self.prepare(latency=(0, 30), backpressure=0.05, ring_log2=5)
        keys = await self.make_keys()
        per_slot = {}
        sessions = []
        edges = set()
        for i in range(SESSIONS):
            slot = i % cfg.num_ctx
            mode = self.modes[i % len(self.modes)]
            ses = self.new_session(slot, slot % cfg.num_queues, mode,
                                   **self.session_kwargs(mode, i, keys))
            bb = qm.BLOCK_BYTES[mode]
            pos = 0
            for k in range(rng.randint(0, 5) + 2):
                size = self.chunk(mode)
                pos += size
                edges.add((bb, pos % bb))
                ses.part(gen, qm.OP_INIT if k == 0 else qm.OP_UPDATE, rng.randbytes(size))
            msg = rng.randbytes(self.chunk(mode))
            if mode in qm.XOF_MODES:
                keep = rng.random() < 0.4
                ses.part(gen, qm.OP_FINAL, msg, rng.choice([0, 1, rng.randint(1, 300), bb]),
                         flags=(1 << qm.FLAG_KEEP_CTX) if keep else 0)
                if keep:
                    extra = rng.randint(1, 2)
                    for k in range(extra):
                        ses.part(gen, qm.OP_SQUEEZE, b"", rng.choice([1, rng.randint(1, 400)]),
                                 flags=(1 << qm.FLAG_KEEP_CTX) if k < extra - 1 else 0)
            else:
                ses.part(gen, qm.OP_FINAL, msg, rng.choice([0, 0, rng.randint(1, qm.DIGEST_BYTES
                                                                              [mode])]))
            per_slot.setdefault(slot, []).extend(ses.parts)
            sessions.append(ses)
        jobs = {q: [] for q in range(cfg.num_queues)}
        for q in range(cfg.num_queues):
            lists = [list(parts) for slot, parts in per_slot.items()
                     if slot % cfg.num_queues == q]
            while lists:
                pick = rng.choice(lists)
                jobs[q].append(pick.pop(0))
                if not pick:
                    lists.remove(pick)
        await self.submit_all(jobs, max_idle=150_000)
        checked, unchecked = self.check_sessions(sessions)
        parts = sum(len(s.parts) for s in sessions)
        self.report(f"{self.get_type_name()} ({cfg.name}): {len(sessions)} sessions, {parts} "
                    f"parts, {sum(len(s.message) for s in sessions)} message bytes, "
                    f"{len(edges)} distinct part edges (block size, position); {checked} "
                    f"session outputs checked against one-shot libraries, {unchecked} with no "
                    f"library; {env.cpl_sb.summary()}")
