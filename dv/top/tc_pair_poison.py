"""One lane of a paired core poisoned by a read error while the other lane completes.

SHA-256 jobs of 600 to 3,000 bytes are queued on every queue, every other job with a one-byte
SLVERR or DECERR range in the middle of its message (the existing error-injection memory), so
that the read error poisons that lane's stream in the middle of a block. Jobs alternate
poisoned and clean along each queue and across neighbouring queues, so that a poisoned job's
partner is mostly clean.
The queue model predicts ST_RD_SLVERR or ST_RD_DECERR (0 output bytes) for each poisoned job;
every clean job must complete with the digest that hashlib computes (architecture
specification, "Errors in one lane": the other lane completes correctly). The test fails
unless the pairing monitor saw, for each of SLVERR and DECERR, a header pair with one poisoned
and one clean job (the corner case actually ran).
"""

import hce_queue_model as qm
from hce_pair_test_base import HcePairTestBase
from hce_tb_memory import AXI_DECERR, AXI_SLVERR

KINDS = ("slverr", "clean", "decerr", "clean")
JOBS = 16


class HcePairPoisonTest(HcePairTestBase):
    """A read error in one lane of a pair; the partner's digest is right."""

    max_cycles = 70_000

    async def pair_body(self):
        env = self.env
        rng = env.rng
        await self.prepare(latency=(0, 20), backpressure=0.05, ring_log2=4)
        nq = env.cfg.num_queues

        def kind_of_index(i):
            # Job j of queue q (i = j * queues + q): kinds alternate along each queue and
            # across neighbouring queues, so that pairs of one queue (submission order) and
            # pairs of two queues (arbitration order) both mix poisoned and clean jobs.
            return KINDS[(i // nq + i % nq) % len(KINDS)]

        def make_job(i):
            desc = env.gen.hash_job(qm.MODE_SHA256, rng.randint(600, 3000))
            kind = kind_of_index(i)
            if kind != "clean":
                where = desc.src_addr + rng.randint(desc.src_len // 3, 2 * desc.src_len // 3)
                env.mem.add_fault(where, 1, AXI_SLVERR if kind == "slverr" else AXI_DECERR,
                                  False)
            return desc

        since, exps = await self.run_queued(make_job, JOBS)
        kind_of = {(e.queue, e.sq_index): kind_of_index(i) for i, e in enumerate(exps)}
        mixed = {"slverr": [], "decerr": []}
        for pair in self.mon.pairs(since):
            kinds = [kind_of.get((h.queue, h.sq_index)) for h in pair]
            for bad in mixed:
                if bad in kinds and "clean" in kinds:
                    mixed[bad].append(self.pair_text(pair))
        for bad, found in mixed.items():
            self.require(found, f"no header pair with one {bad.upper()}-poisoned and one "
                                f"clean job was observed: the corner case did not run "
                                f"({len(self.mon.pairs(since))} pairs in all)")
        self.report(f"{self.get_type_name()} ({env.cfg.name}): mixed pairs SLVERR "
                    f"{len(mixed['slverr'])}, DECERR {len(mixed['decerr'])}; "
                    f"{env.cpl_sb.summary()}, {env.digest_sb.checked} digests checked")
        env.mem.clear_faults()
