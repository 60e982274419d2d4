"""Read errors on the source of session parts: every part completes, and the slot is as if
the part had not been submitted.

From the programming model ("Multi-part sessions", "What a failed part does to the slot"):
an OP_INIT, OP_UPDATE or OP_FINAL whose source read returns SLVERR or DECERR ends with
ST_RD_SLVERR or ST_RD_DECERR and leaves the slot unchanged. On queue 0, sessions of SHA-256,
SHA-512, SHA3-256 and SHAKE128 take faulted OP_UPDATE parts of lengths under a block, of one
block, of several blocks and of 1 KiB (the faulted byte at a random place, SLVERR or DECERR),
each between good parts; a faulted OP_FINAL follows; then each session ends with a good
OP_FINAL, whose digest must equal the one-shot result over the good parts only. Hash jobs run
on the other queues, so a hang of queue 0 behind a faulted part also shows there as a
watchdog. Expected records come from the context model, outputs from hashlib.
"""

import hce_queue_model as qm
from hce_tb_memory import AXI_DECERR, AXI_SLVERR
from tc_ctx_base import HceCtxTestBase

MODES = (qm.MODE_SHA256, qm.MODE_SHA512, qm.MODE_SHA3_256, qm.MODE_SHAKE128)
RESPONSES = {AXI_SLVERR: qm.ST_RD_SLVERR, AXI_DECERR: qm.ST_RD_DECERR}


class HceCtxReadErrorTest(HceCtxTestBase):
    """Faulted session parts complete and change nothing."""

    max_cycles = 36_000

    def _faulted(self, ses, opcode, length, resp):
        """A part of ses whose source has one faulted byte; not added to the session."""
        env = self.env
        rng = env.rng
        desc = env.gen.session_part(opcode, ses.mode, ses.slot, rng.randbytes(length),
                                    out_len=0)
        env.mem.add_fault(desc.src_addr + rng.randrange(length), 1, resp, False)
        return desc, RESPONSES[resp]

    async def seq_body(self):
        env = self.env
        cfg, gen, rng = env.cfg, env.gen, env.rng
        await self.prepare(latency=(0, 20), backpressure=0.05, ring_log2=5)
        sessions = [self.new_session(i % cfg.num_ctx, 0, mode) for i, mode in enumerate(MODES)]
        sessions = sessions[:cfg.num_ctx]
        bad = []
        order = []
        for ses in sessions:
            blk = qm.BLOCK_BYTES[ses.mode]
            ses.part(gen, qm.OP_INIT, rng.randbytes(rng.randint(0, 2 * blk)))
            order.append(ses.parts[-1])
            for length in (1, blk - 1, blk, 3 * blk + 5, 1024):
                desc, status = self._faulted(ses, qm.OP_UPDATE, length,
                                             rng.choice(list(RESPONSES)))
                bad.append((desc, status))
                order.append(desc)
                ses.part(gen, qm.OP_UPDATE, rng.randbytes(rng.randint(0, blk + 3)))
                order.append(ses.parts[-1])
            desc, status = self._faulted(ses, qm.OP_FINAL, rng.randint(1, 200),
                                         rng.choice(list(RESPONSES)))
            bad.append((desc, status))
            order.append(desc)
            ses.part(gen, qm.OP_FINAL, rng.randbytes(rng.randint(0, 100)))
            order.append(ses.parts[-1])
        jobs = {q: [gen.random_hash_job(qm.HASH_MODES, max_len=800) for _ in range(3)]
                for q in range(1, cfg.num_queues)}
        jobs[0] = order
        _, exps = await self.submit_all(jobs)
        by_tag = {e.desc.tag: e for e in exps}
        for desc, status in bad:
            got = by_tag[desc.tag].status
            self.require(got == status, f"faulted opcode {desc.opcode:#x}"
                         f" of {desc.src_len} bytes on slot {desc.ctx_slot}: the context model "
                         f"gives {qm.STATUS_NAMES.get(got, hex(got))}, the specification "
                         f"{qm.STATUS_NAMES[status]}")
        checked, unchecked = self.check_sessions(sessions)
        self.require(unchecked == 0, "a session without an independent result")
        await env.driver.check_and_clear_irqs()
        self.report(f"{self.get_type_name()} ({cfg.name}): {len(bad)} faulted parts, "
                    f"{checked} session digests checked after them; {env.cpl_sb.summary()}")
