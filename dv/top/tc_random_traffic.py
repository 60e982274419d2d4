"""Random hash and XOF traffic on every queue at once, under backpressure.

Every OP_HASH mode (the twelve fixed-output modes, SHAKE and cSHAKE with random output
lengths, including lengths around the rate where the squeeze re-permutes), random messages of 0
to 8 KiB at random byte offsets, unaligned output buffers, random memory latency per burst, read
bursts returned out of order and interleaved by ID, and random stalls on every AXI4 channel.
"""

import hce_queue_model as qm
from hce_test_base import HceBaseTest


class HceRandomTrafficTest(HceBaseTest):
    """All queues, all modes, random lengths, backpressure."""

    max_cycles = 98_000

    async def body(self):
        env = self.env
        cfg = env.cfg
        env.set_latency(read=(0, 40), write=(0, 30))
        env.set_backpressure(0.25)
        env.rd.interleave = True
        per_queue = 10 if cfg.num_queues > 2 else 16
        await self.setup_queues(sq_log2=3, cq_log2=3)
        jobs = {}
        for q in range(cfg.num_queues):
            flags = 0
            jobs[q] = []
            for _ in range(per_queue):
                flags = (1 << qm.FLAG_IRQ) if env.rng.random() < 0.2 else 0
                jobs[q].append(env.gen.random_hash_job(qm.HASH_MODES, flags=flags))
        await self.run_traffic(jobs)
        await env.driver.check_and_clear_irqs()
        self.report(f"{self.get_type_name()} ({cfg.name}): {env.cpl_sb.summary()}, "
                    f"{env.digest_sb.checked} digests checked, {env.rd.bursts_served} read "
                    f"bursts ({env.rd.reordered} served ahead of an older burst)")
