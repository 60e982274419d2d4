"""Chain jobs whose first chain value read fails after the template read, after other traffic.

Read DMA microarchitecture ("Output streams"; the checks are tc_rdma_status_base's) and the
programming model ("Chain and tree jobs": the template is read from tmpl_addr, then the first
chain value from src). After a round of random hash jobs on every queue, SHA-256 OP_CHAIN jobs
with a template of whole bus beats (32 or 48 bytes) at a 64-byte boundary, read first, and a
first chain value (16 or 32 bytes) whose every R beat answers DECERR. Every such job must end
ST_RD_DECERR with no output (the sequencer model predicts it from the fault ranges); the
random hash jobs around them ST_OK with the digest of hashlib.
"""

import hce_queue_model as qm
from tc_rdma_status_base import HceRdmaStatusBase

# (template bytes, n): whole beats of both bus widths, the chain value behind the counter.
CHAINS = ((48, 32), (32, 16), (48, 16), (32, 31))


class HceRdmaStatusChainTest(HceRdmaStatusBase):
    """Template read, then a chain value read that fails on every beat."""

    max_cycles = 40_000

    async def status_body(self):
        env = self.env
        nq = env.cfg.num_queues
        await self.run_traffic_round(2)
        for i, (tmpl_len, n) in enumerate(CHAINS):
            await self.run_failing(i % nq, [self.chain_job(qm.MODE_SHA256, tmpl_len, n)])
            await self.run_traffic_round(1)
