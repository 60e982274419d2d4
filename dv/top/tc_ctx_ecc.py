"""A double-bit error in a context that a queued part is about to restore; a single-bit error.

Sessions are open on every queue. On queue 0 a long SHA-512 hash job runs, and behind it,
fenced (FLAG_FENCE: it waits until the hash job has completed), an OP_UPDATE of the SHA-256
session in slot 0. While the part waits, the context store's injection register (INJ_CTX,
doc/ras.rst, "Injection") is armed for the next read of the array with two flipped bits, the
scrubber being off (SCRUB_CTRL), and the other queues run only jobs that read no slot (hash
jobs and OP_INIT parts of new sessions). The part's restore reads the slot's header first: the
part must end ST_ECC_CTX with a detail word naming the context store (source 4) and an
uncorrectable error (class 2), the slot must be empty afterwards (its next OP_UPDATE ends
ST_CTX_INVALID, a new OP_INIT there works), CNT_CTX.UNCORR counts one more, and every other
session, job and queue finishes correctly (programming model, "What a failed part does to the
slot"). The same with one flipped bit: corrected and counted, the session goes on and its
digest is right. INJ_CTX.DONE must read 1 after each injected part.
"""

import hce_ctx_model as cm
import hce_queue_model as qm
from tc_chain_base import CNT_CTX, INJ_CTX
from tc_ctx_base import HceCtxTestBase

ERR_SRC_CTX = 4


class HceCtxEccTest(HceCtxTestBase):
    """Context store ECC on a restore."""

    max_cycles = 84_000

    async def _round(self, double):
        env = self.env
        cfg = env.cfg
        gen = env.gen
        rng = env.rng
        drv = env.driver
        target = self.new_session(0, 0, qm.MODE_SHA256)
        others = [self.new_session(s, s % cfg.num_queues, rng.choice(qm.HASH_MODES))
                  for s in range(1, min(cfg.num_ctx, 2 * cfg.num_queues))]
        for ses in [target] + others:
            ses.part(gen, qm.OP_INIT, rng.randbytes(rng.randint(0, 500)))
        await self.submit_all({q: [s.parts[0] for s in [target] + others if s.queue == q]
                               for q in range(cfg.num_queues)})
        before = await env.csr.read(CNT_CTX)
        long_job = gen.hash_job(qm.MODE_SHA512, 8192)
        part = target.part(gen, qm.OP_UPDATE, rng.randbytes(rng.randint(1, 1000)),
                           flags=1 << qm.FLAG_FENCE)
        since = self.mon.mark()
        long_exp = drv.write_descriptor(0, long_job)
        # The restore reads the header word first: that read takes the injection.
        self.model.ctx.inject(0, cm.CTX_WORD_HDR, double=double)
        exp = drv.write_descriptor(0, part)
        await drv.doorbell(0)
        await self.wait_for(lambda: self.mon.header_of(0, long_exp.sq_index, since), 20_000,
                            "the SHA-512 job at an engine")
        await self.arm_read_injection(INJ_CTX, double)
        traffic = {q: [gen.random_hash_job(qm.HASH_MODES, max_len=1000)]
                   for q in range(1, cfg.num_queues)}
        await self.submit_all(traffic)
        await drv.wait_all(max_idle=100_000)
        rec = next((r for _, q, r in drv.records if q == 0 and r.tag == part.tag), None)
        what = "double-bit" if double else "single-bit"
        if double:
            self.require(exp.status == qm.ST_ECC_CTX, f"the model gives "
                         f"{qm.STATUS_NAMES[exp.status]} for the poisoned part")
            if rec is not None:
                self.check_detail(rec, ERR_SRC_CTX, "ST_ECC_CTX")
        await self.check_injection(INJ_CTX, CNT_CTX, before, double, "context store")
        # The rest of every session; the poisoned slot is empty and takes a new OP_INIT.
        jobs = {q: [] for q in range(cfg.num_queues)}
        for ses in others:
            ses.part(gen, qm.OP_UPDATE, rng.randbytes(rng.randint(0, 700)))
            ses.part(gen, qm.OP_FINAL, rng.randbytes(rng.randint(0, 100)))
            jobs[ses.queue] += ses.parts[1:]
        tail = [target.part(gen, qm.OP_UPDATE, rng.randbytes(50))]
        if double:
            fresh = self.new_session(0, 0, qm.MODE_SHA256)
            fresh.part(gen, qm.OP_INIT, rng.randbytes(70))
            fresh.part(gen, qm.OP_FINAL, rng.randbytes(3))
            tail += fresh.parts
            checked = [fresh] + others
        else:
            tail.append(target.part(gen, qm.OP_FINAL, rng.randbytes(9)))
            checked = [target] + others
        jobs[0] += tail
        _, exps = await self.submit_all(jobs)
        if double:
            by_tag = {e.desc.tag: e for e in exps}
            self.require(by_tag[tail[0].tag].status == qm.ST_CTX_INVALID,
                         "the model does not give ST_CTX_INVALID after ST_ECC_CTX")
        good, _ = self.check_sessions(checked)
        self.report(f"{self.get_type_name()} ({cfg.name}): {what}: {good} session outputs "
                    f"checked; {env.cpl_sb.summary()}")

    async def seq_body(self):
        env = self.env
        await self.prepare(latency=(0, 20), backpressure=0.05, ring_log2=4)
        await self.scrub_off()
        await self._round(double=False)
        await self._round(double=True)
