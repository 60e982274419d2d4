"""Ring wrap-around, phase flips and a full completion ring.

Submission rings of 4 entries and completion rings of 2 entries (one usable slot: the engine
must stall until software moves CQ_HEAD), many short jobs per queue, so that both rings wrap
many times and the phase bit flips on every pass. Queues get different WRR weights.
"""

import hce_queue_model as qm
from hce_test_base import HceBaseTest


class HceRingWrapTest(HceBaseTest):
    """Small rings, many wraps."""

    max_cycles = 49_000

    async def body(self):
        env = self.env
        cfg = env.cfg
        env.set_backpressure(0.1)
        await env.driver.init_global()
        for q in range(cfg.num_queues):
            await env.driver.setup_queue(q, sq_log2=2, cq_log2=1 + (q & 1),
                                         weight=1 + 3 * (q % 3))
        per_queue = 20 if cfg.num_queues > 2 else 40
        modes = (qm.MODE_SHA256, qm.MODE_SHA3_256, qm.MODE_SHA512, qm.MODE_SHAKE128,
                 qm.MODE_SHA224)
        jobs = {q: [env.gen.hash_job(env.rng.choice(modes), env.rng.randint(0, 200))
                    for _ in range(per_queue)] for q in range(cfg.num_queues)}
        # A few OP_NOP descriptors: a record with no work.
        for q in range(cfg.num_queues):
            jobs[q].insert(env.rng.randint(0, per_queue), qm.HceDescriptor(
                opcode=qm.OP_NOP, mode=0, tag=env.gen.tag()))
        await self.run_traffic(jobs, max_batch=3, max_gap=50)
        self.report(f"{self.get_type_name()} ({cfg.name}): {env.cpl_sb.summary()}")
