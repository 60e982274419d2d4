"""One record per descriptor over many passes of small rings, under random memory timing.

A long run of the ring wrap case, to find a descriptor completed twice or not at all: rings
of 4 submission entries and 2, 4 or 8 completion entries (1, 3 or 7 usable slots), short hash
jobs and OP_NOP descriptors on every queue at once, random read and write latencies and
backpressure on every AXI channel (write responses of the completion records and of the data
come back in random order of time), and descriptors submitted one to three at a time. The
bound checker hce_qmgr_once_chk asserts one record per (queue, sq_index) per pass at the queue
manager, and the driver checks each record's slot, phase and sq_index against the queue
model. HCE_RING_JOBS sets the descriptors per queue (default 250 on Secure-boot, 60 per queue
on Datacenter-RoT); the report line gives the descriptors, passes and cycles run. A run of
2,000 descriptors on Secure-boot took about 300 s; the simulation's wall-clock limit of 600 s
(dv/hce_sim.py) ends a longer one, which then fails.
"""

import os

import hce_queue_model as qm
from hce_test_base import HceBaseTest


class HceIsoRingLongTest(HceBaseTest):
    """Many passes over small rings: every descriptor exactly one record."""

    max_cycles = 280_000

    async def body(self):
        env = self.env
        cfg = env.cfg
        env.set_latency(read=(0, 40), write=(0, 40), write_resp=(0, 60))
        env.set_backpressure(0.3)
        await env.driver.init_global()
        default = 250 if cfg.num_queues <= 2 else 60
        per_queue = int(os.environ.get("HCE_RING_JOBS", default))
        for q in range(cfg.num_queues):
            await env.driver.setup_queue(q, sq_log2=2, cq_log2=1 + (q % 3),
                                         weight=1 + (q % 4))
        modes = (qm.MODE_SHA256, qm.MODE_SHA3_256, qm.MODE_SHA512, qm.MODE_SHAKE128,
                 qm.MODE_SHA224)
        jobs = {}
        for q in range(cfg.num_queues):
            descs = []
            for _ in range(per_queue):
                if env.rng.random() < 0.15:
                    descs.append(qm.HceDescriptor(opcode=qm.OP_NOP, mode=0, tag=env.gen.tag()))
                else:
                    descs.append(env.gen.hash_job(env.rng.choice(modes),
                                                  env.rng.randint(0, 130)))
            jobs[q] = descs
        await self.run_traffic(jobs, max_batch=3, max_gap=30)
        passes = per_queue // 4
        self.report(f"{self.get_type_name()} ({cfg.name}): {per_queue * cfg.num_queues} "
                    f"descriptors, {passes} passes over each submission ring; "
                    f"{env.cpl_sb.summary()}")
