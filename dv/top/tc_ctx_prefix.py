"""Chain and tree jobs that take their midstate from a saved session (SEQ_PRE_CTX).

Programming model, "Chain and tree jobs", "Prefix": the cached midstate is the chaining value
of the SHA-2 session in context slot ``ctx``, which must be of the job's mode, have absorbed
a non-zero multiple of the block size and hold no partial block; otherwise ST_CTX_INVALID
before the first hash; the slot is read and not changed. Cases:

* a SHA-256 session of two blocks (OP_INIT of 64 bytes, OP_UPDATE of 64) and a chain job on
  it; a SHA-512 session of three blocks and a tree job on it: the model's results (the
  padding counts the session's byte count), and afterwards each session goes on to its
  OP_FINAL with the digest of its own message (the job did not change the slot);
* ST_CTX_INVALID: a session with a partial block, a session of another mode (SHA-512 for a
  SHA-256 chain), a session that has absorbed nothing (its state is the IV), and an empty
  slot (ended by the OP_FINAL of the first round).

Not covered: an HMAC session as a prefix (ST_CTX_INVALID; it needs the key store).

Every session here is on queue 0, with the chain and tree jobs behind its parts.
"""

import hce_queue_model as qm
import hce_seq_model as sm
from tc_ctx_base import HceCtxTestBase


class HceCtxPrefixTest(HceCtxTestBase):
    """SEQ_PRE_CTX prefixes: valid and invalid slots."""

    max_cycles = 540_000

    def _chain_on(self, slot, mode=qm.MODE_SHA256):
        job = self.env.gen.random_chain_job(mode, steps=self.env.rng.randint(1, 20),
                                            pre_choices=[sm.SEQ_PRE_NONE])
        view = self.env.gen.seq_view(job)
        view.spec.pre_src = sm.SEQ_PRE_CTX
        view.ctx_slot = slot
        return qm.HceDescriptor.unpack(view.pack())

    def _tree_on(self, slot, mode):
        job = self.env.gen.random_tree_job(mode, self.env.rng.randint(2, 60), cfg=self.env.cfg,
                                           pre_choices=[sm.SEQ_PRE_NONE])
        view = self.env.gen.seq_view(job)
        view.spec.pre_src = sm.SEQ_PRE_CTX
        view.ctx_slot = slot
        return qm.HceDescriptor.unpack(view.pack())

    async def _phase(self, specs):
        """specs: (mode, init bytes, update bytes, job builder, expected status) per slot."""
        gen = self.env.gen
        rng = self.env.rng
        sessions = []
        jobs = []
        for slot, (mode, init_len, upd_len, build, status) in enumerate(specs):
            ses = self.new_session(slot, 0, mode)
            if init_len is not None:
                ses.part(gen, qm.OP_INIT, rng.randbytes(init_len))
                if upd_len:
                    ses.part(gen, qm.OP_UPDATE, rng.randbytes(upd_len))
            job = build(slot)
            jobs.append((job, status))
            sessions.append(ses)
        descs = [d for s in sessions for d in s.parts] + [j for j, _ in jobs]
        _, exps = await self.submit_all({0: descs})
        by_tag = {e.desc.tag: e for e in exps}
        for job, status in jobs:
            got = by_tag[job.tag].status
            self.require(got == status, f"prefix job on slot {job.ctx_slot}: the model gives "
                         f"{qm.STATUS_NAMES[got]}, the specification {qm.STATUS_NAMES[status]}")
        finals = []
        for ses in sessions:
            if ses.parts:
                finals.append(ses.part(gen, qm.OP_FINAL, rng.randbytes(rng.randint(0, 30))))
        await self.submit_all({0: finals})
        return self.check_sessions([s for s in sessions if s.parts])

    async def seq_body(self):
        await self.prepare(latency=(0, 20), backpressure=0.05, ring_log2=5)
        sha256, sha512 = qm.MODE_SHA256, qm.MODE_SHA512
        ok, invalid = qm.ST_OK, qm.ST_CTX_INVALID
        chain = self._chain_on
        first = [(sha256, 64, 64, chain, ok),
                 (sha512, 256, 128, lambda s: self._tree_on(s, sha512), ok),
                 (sha256, 100, 0, chain, invalid),
                 (sha512, 128, 0, chain, invalid)]
        second = [(sha256, 0, 0, chain, invalid),
                  (sha256, None, 0, chain, invalid),
                  (sha256, 128, 0, lambda s: self._tree_on(s, sha256), ok),
                  (sha512, 128, 0, lambda s: self._chain_on(s, sha512), ok)]
        checked = 0
        for specs in (first, second):
            specs = specs[:self.env.cfg.num_ctx]
            good, _ = await self._phase(specs)
            checked += good
        self.report(f"{self.get_type_name()} ({self.env.cfg.name}): {checked} session digests "
                    f"checked after their prefix jobs; {self.env.cpl_sb.summary()}")
