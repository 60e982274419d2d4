"""Random pairing traffic: partners from queues of different WRR weights, random lengths of
0 to 8 KiB, random gaps between doorbells.

Every queue gets its own WRR weight (1, 2, 4 or 8 at random, at least two different) and
random OP_HASH jobs: mostly SHA-224 and SHA-256 of random lengths up to 8 KiB, a fifth in other
modes (whole-core jobs that a pair must not delay or corrupt), in random batches with random
gaps of up to 600 aclk cycles between doorbells, under random memory latency, backpressure
and out-of-order read responses, so that pairs form and break at every phase of a partner's
job. Digests are checked against hashlib and records against the queue model. The test fails
unless the pairing monitor saw two jobs from queues of different weights run in the two lanes
of one core together (a header pair, or a lane job started beside a running one), a core go
from a paired compression to one lane (a pair broke) and from one lane to both (a pair formed
after a lone job, or a job joined a running lane).
"""

import hce_queue_model as qm
from hce_pair_test_base import HcePairTestBase

WEIGHTS = (1, 2, 4, 8)
SHA256_FAMILY = (qm.MODE_SHA224, qm.MODE_SHA256)


class HcePairRandomTest(HcePairTestBase):
    """Pairs forming and breaking under random traffic."""

    max_cycles = 250_000

    async def pair_body(self):
        env = self.env
        rng = env.rng
        drv = env.driver
        env.set_latency(read=(0, 40), write=(0, 30))
        env.set_backpressure(0.15)
        env.rd.interleave = True
        nq = env.cfg.num_queues
        weights = [rng.choice(WEIGHTS) for _ in range(nq)]
        if len(set(weights)) == 1:
            weights[0] = WEIGHTS[(WEIGHTS.index(weights[0]) + 1) % len(WEIGHTS)]
        await drv.init_global()
        for q in range(nq):
            await drv.setup_queue(q, sq_log2=3, cq_log2=3, weight=weights[q])
        since = self.mon.mark()
        per_queue = 8 if nq > 2 else 24
        jobs = {q: [env.gen.random_hash_job(SHA256_FAMILY if rng.random() < 0.8
                                            else qm.HASH_MODES) for _ in range(per_queue)]
                for q in range(nq)}
        await self.run_traffic(jobs, max_gap=600)
        pairs = self.mon.pairs(since)
        partners = self.mon.lane_partners(since)
        cross = [p for p in partners if weights[p[0].queue] != weights[p[1].queue]]
        moves = self.mon.transitions(since)
        total, paired = self.mon.block_counts(since)
        self.require(cross, f"no two jobs from queues of different weights ran in the two "
                            f"lanes of one core together (weights {weights}, {len(pairs)} "
                            f"header pairs, {len(partners)} lane partners)")
        self.require(moves["break"] and moves["form"],
                     f"lane-mask changes between compressions: {moves}; pairs must break "
                     f"and form")
        self.report(f"{self.get_type_name()} ({env.cfg.name}): weights {weights}, "
                    f"{len(pairs)} header pairs, {len(partners)} lane partners ({len(cross)} "
                    f"across weights), mask changes {moves}, "
                    f"{paired} of {total} SHA-224/256 blocks paired; {env.cpl_sb.summary()}, "
                    f"{env.digest_sb.checked} digests checked")
