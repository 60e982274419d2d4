"""A cSHAKE128 job whose S fills exactly one bus beat, its source failing on every beat, as
the first job after reset and again after other traffic.

Read DMA microarchitecture ("Output streams"; the checks are tc_rdma_status_base's): OP_HASH
cSHAKE128 with N empty and S of exactly one bus beat (8 bytes on Secure-boot, 16 on
Datacenter-RoT) at a 64-byte boundary, and a source of 183 bytes at a 256-byte boundary whose
every R beat answers DECERR, 20-cycle memory. It runs as the first job after reset, then after
a round of random hash jobs on every queue, then once more on every queue. Every one of these
jobs must end ST_RD_DECERR with no output, and the bound checker's rule (no status on a beat
without poison) must hold throughout.
"""

import hce_queue_model as qm
from tc_rdma_status_base import HceRdmaStatusBase

SRC_BYTES = 183
OUT_BYTES = 32


class HceRdmaStatusFirstTest(HceRdmaStatusBase):
    """One-beat S, failing source: first job after reset, then after traffic."""

    max_cycles = 30_000

    def _job(self):
        return self.cust_job(qm.MODE_CSHAKE128, SRC_BYTES, 0, self.beat(), OUT_BYTES)

    async def status_body(self):
        env = self.env
        await self.run_failing(0, [self._job()])
        await self.run_traffic_round(3)
        for q in range(env.cfg.num_queues):
            await self.run_failing(q, [self._job()])
        await self.run_traffic_round(1)
