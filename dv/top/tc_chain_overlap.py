"""Short SHA-256 chain jobs in both lanes of a core, their outputs held up by the write side.

Programming model ("Chain and tree jobs") and sequencer microarchitecture (in-flight pairing:
two SHA-256 chain jobs share one core's two lanes, and each job's output and status go out
as one piece). Sixteen SHA-256 chain jobs of 1 to 3 steps per queue, paired in the lanes,
with heavy AXI backpressure on AW, W and B and long write latency, so that one lane's output
is still being taken while the other lane's job ends. Every record and output comes from the
sequencer model (a chain output mixed with the other lane's would differ).
"""

import hce_seq_model as sm
from tc_chain_base import HceSeqTestBase

JOBS_PER_QUEUE = 16


class HceChainOverlapTest(HceSeqTestBase):
    """Paired short SHA-256 chains under write backpressure."""

    max_cycles = 200_000

    async def seq_body(self):
        env = self.env
        cfg = env.cfg
        rng = env.rng
        await self.prepare(latency=(20, 80), backpressure=0.6, ring_log2=5)
        jobs = {q: [env.gen.random_chain_job(sm.MODE_SHA256, False, steps=rng.randint(1, 3))
                    for _ in range(JOBS_PER_QUEUE)]
                for q in range(cfg.num_queues)}
        await self.submit_all(jobs)
        self.report(f"{self.get_type_name()} ({cfg.name}): {env.cpl_sb.summary()}")
