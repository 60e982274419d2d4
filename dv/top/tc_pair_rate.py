"""Pairing rate on sixteen queued 1 KiB SHA-256 jobs.

Sixteen 1 KiB SHA-256 descriptors are written on all queues (spread evenly) before any
doorbell, then every doorbell is rung; memory answers after 20 aclk cycles, without
backpressure. The pairing monitor counts the SHA-224/256 blocks that each core started and
those that started together with a block of the other lane. The line
`PERF top_pairing_rate <percent> percent limit 90` is printed; below the specification's
limit of 90 % (percent of SHA-224/256 blocks that ran paired) the test fails. Digests are
checked by the digest scoreboard (hashlib) and the records by the queue model.
"""

import hce_queue_model as qm
from hce_pair_test_base import HcePairTestBase

LIMIT_PERCENT = 90
JOBS = 16
MSG_BYTES = 1024


class HcePairRateTest(HcePairTestBase):
    """Percent of SHA-256 blocks that ran paired, sixteen queued jobs."""

    max_cycles = 20_000

    async def pair_body(self):
        env = self.env
        await self.prepare(latency=(20, 20), backpressure=0, ring_log2=4)
        since, _ = await self.run_queued(
            lambda i: env.gen.hash_job(qm.MODE_SHA256, MSG_BYTES), JOBS)
        total, paired = self.mon.block_counts(since)
        if total == 0:
            raise AssertionError("no SHA-256 block start was observed")
        self.report(f"{self.get_type_name()} ({env.cfg.name}): {total} SHA-256 blocks "
                    f"started, {paired} paired, {len(self.mon.pairs(since))} header pairs, "
                    f"{env.cpl_sb.summary()}, {env.digest_sb.checked} digests checked")
        self.perf("top_pairing_rate", 100.0 * paired / total, "percent", LIMIT_PERCENT,
                  at_least=True)
