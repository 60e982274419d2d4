"""Node stack spill and refill with legal tree jobs, in the configuration under test.

The trees the sequencer document names as reaching the spill area (doc/seq.rst, "Window,
spill and refill"): 4,096 leaves of 32 bytes in SHA-256, split over the two lanes (D = 10,
C = 8: two nodes per part go to memory), 1,024 leaves of 64 bytes in SHA-512 (D = 9, C = 8)
and 1,024 leaves of 64 bytes in SHAKE256 (D = 9, C = 8), each with exactly the spill area the
programming model's formula gives, under random memory latency and AXI backpressure, with a
hash job on each other queue. Each root comes from the sequencer model; the spill writes the
design makes must be the model's transfers byte for byte, and every byte the model refills
must be read back from the area. A job the model gives no spill transfer fails the test: it
would not reach the spill path.
"""

import hce_queue_model as qm
import hce_seq_model as sm
from tc_chain_base import HceSeqTestBase

CASES = ((sm.MODE_SHA256, 4096, 32), (sm.MODE_SHA512, 1024, 64), (sm.MODE_SHAKE256, 1024, 64))


class HceTreeSpillTest(HceSeqTestBase):
    """Spill and refill reached by legal trees."""

    max_cycles = 540_000

    async def seq_body(self):
        env = self.env
        cfg = env.cfg
        gen = env.gen
        await self.prepare(latency=(0, 40), backpressure=0.1, ring_log2=3)
        jobs = {q: [] for q in range(cfg.num_queues)}
        for i, (mode, leaves, n) in enumerate(CASES):
            q = i % cfg.num_queues
            jobs[q].append(gen.random_tree_job(mode, leaves, False, cfg=cfg, n=n,
                                               pre_choices=[sm.SEQ_PRE_MEM]))
        for q in range(cfg.num_queues):
            jobs[q].append(gen.random_hash_job(qm.HASH_MODES, max_len=2000))
        _, exps = await self.submit_all(jobs, max_idle=200_000)
        for exp in exps:
            if exp.desc.opcode != qm.OP_TREE:
                continue
            spills, refills = self.check_spill(exp)
            view = gen.seq_view(exp.desc)
            self.require(spills > 0 and refills > 0,
                         f"tree of {view.spec.leaf_count} leaves of {view.spec.n} bytes in "
                         f"{qm.MODE_NAMES[exp.desc.mode]}: the model gives {spills} spills and "
                         f"{refills} refills; the case does not reach the spill path")
            self.report(f"{self.get_type_name()} ({cfg.name}): {qm.MODE_NAMES[exp.desc.mode]} "
                        f"{view.spec.leaf_count} x {view.spec.n} bytes, spill area "
                        f"{view.spec.spill_len} bytes: {spills} spills, {refills} refills")
        self.report(f"{self.get_type_name()} ({cfg.name}): {env.cpl_sb.summary()}")
