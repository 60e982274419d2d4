"""SHA-224 paired with SHA-256 under load.

Sixteen jobs alternating SHA-224 and SHA-256 along each queue and across queues (random
lengths 0 to 2,000 bytes, a quarter with a truncated output length) are queued on all queues
before the doorbells. A pair may mix the
two modes (architecture specification, "Job headers": the two jobs may differ in mode): their
initial values and digest sizes differ (FIPS 180-4, sections 5.3.2 and 5.3.3, 6.3), so a lane
that took the other lane's mode shows as a wrong digest (hashlib). The test fails unless the
pairing monitor saw at least one header pair of one SHA-224 and one SHA-256 job.
"""

import hce_queue_model as qm
from hce_pair_test_base import HcePairTestBase

JOBS = 16
MIXED = {qm.MODE_SHA224, qm.MODE_SHA256}


class HcePairSha224Test(HcePairTestBase):
    """Mixed-mode pairs of SHA-224 and SHA-256."""

    max_cycles = 49_000

    async def pair_body(self):
        env = self.env
        rng = env.rng
        await self.prepare(latency=(0, 20), backpressure=0.1, ring_log2=4)
        nq = env.cfg.num_queues

        def make_job(i):
            # Modes alternate along each queue and across neighbouring queues, so that pairs
            # of one queue and pairs of two queues both mix them.
            mode = qm.MODE_SHA224 if (i // nq + i % nq) % 2 == 0 else qm.MODE_SHA256
            out_len = rng.randint(1, qm.DIGEST_BYTES[mode]) if rng.random() < 0.25 else 0
            return env.gen.hash_job(mode, rng.randint(0, 2000), out_len=out_len)

        since, _ = await self.run_queued(make_job, JOBS)
        pairs = self.mon.pairs(since)
        mixed = [p for p in pairs if {p[0].mode, p[1].mode} == MIXED]
        self.require(mixed, f"no header pair of a SHA-224 and a SHA-256 job was observed "
                            f"({len(pairs)} pairs in all)")
        self.report(f"{self.get_type_name()} ({env.cfg.name}): {len(pairs)} pairs, "
                    f"{len(mixed)} of SHA-224 with SHA-256; {env.cpl_sb.summary()}, "
                    f"{env.digest_sb.checked} digests checked")
