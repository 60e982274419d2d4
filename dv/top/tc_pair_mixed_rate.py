"""Pairing rate of a random mixed-mode workload (printed, no limit).

Every queue gets random OP_HASH jobs (half SHA-224 or SHA-256, half any other hash mode,
random lengths to 8 KiB, random output lengths, unaligned buffers), submitted in random
batches with random gaps between doorbells, under random memory latency and backpressure.
The pairing monitor counts the SHA-224/256 blocks started and those that ran paired; the line
`PERF top_pairing_rate_mixed <percent> percent limit none` is printed. Digests are checked by
the digest scoreboard and records by the queue model. The aclk cycles from the first
doorbell's submission to the last record are printed as
`PERF top_pair_mixed_cycles <cycles> aclk_cycles limit none`.
"""

import hce_queue_model as qm
from hce_pair_test_base import HcePairTestBase
from hce_tb_clock import HceTbClock

SHA256_FAMILY = (qm.MODE_SHA224, qm.MODE_SHA256)


class HcePairMixedRateTest(HcePairTestBase):
    """Pairing rate of random mixed traffic."""

    max_cycles = 62_000

    async def pair_body(self):
        env = self.env
        rng = env.rng
        await self.prepare(latency=(0, 30), backpressure=0.1, ring_log2=3)
        per_queue = 6 if env.cfg.num_queues > 2 else 16
        since = self.mon.mark()
        jobs = {q: [env.gen.random_hash_job(SHA256_FAMILY if rng.random() < 0.5
                                            else qm.HASH_MODES) for _ in range(per_queue)]
                for q in range(env.cfg.num_queues)}
        start = HceTbClock.cycle()
        await self.run_traffic(jobs, max_gap=300)
        elapsed = HceTbClock.cycle() - start
        total, paired = self.mon.block_counts(since)
        if total == 0:
            raise AssertionError("no SHA-224/256 block start was observed")
        percent = 100.0 * paired / total
        self.report(f"{self.get_type_name()} ({env.cfg.name}): {total} SHA-224/256 blocks, "
                    f"{paired} paired, {env.cpl_sb.summary()}, {env.digest_sb.checked} "
                    f"digests checked")
        self.report(f"PERF top_pairing_rate_mixed {percent:.2f} percent limit none")
        self.report(f"PERF top_pair_mixed_cycles {elapsed} aclk_cycles limit none")
