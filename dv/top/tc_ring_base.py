"""Rings at bases with alternating address bits, each submission ring across an 8 MiB boundary.

Register reference (SQ_BASE_HI:LO and CQ_BASE_HI:LO: any entry-aligned 64-bit address) and
the programming model ("Rings"). On every queue the submission ring of 64 entries starts in
the last 4 KiB page below an 8 MiB boundary, at a base whose bits 23 to 46 alternate (0101...
on even queues, 1010... on odd ones) and whose bits 12 to 22 are all set; the completion ring
follows above the boundary. Twice the ring's entries of SHA-256 and SHA3-256 jobs run on every
queue, so every ring wraps and its entries lie on both sides of the boundary. Records come from
the queue model and digests from hashlib (the scoreboards).
"""

import hce_queue_model as qm
from hce_test_base import HceBaseTest

SQ_LOG2 = 6
# Bits 12 to 22 set: the page just below an 8 MiB boundary.
PAGE_BELOW_8M = 0x7F_F000
PATTERNS = (0x5555_5555_5555, 0xAAAA_AAAA_AAAA)
HIGH_MASK = ((1 << 47) - 1) & ~((1 << 23) - 1)
# The allocator puts a page-aligned buffer at the first page past its pointer and guard band.
GUARD_BYTES = 64


class HceRingBaseTest(HceBaseTest):
    """Rings at alternating-bit bases, wrapping across an 8 MiB boundary."""

    max_cycles = 120_000

    async def body(self):
        env = self.env
        cfg = env.cfg
        rng = env.rng
        await env.driver.init_global()
        bases = []
        for q in range(cfg.num_queues):
            high = (PATTERNS[q % 2] << 23 & HIGH_MASK) + (q << 40)
            env.mem.next_free = max(env.mem.next_free, high | PAGE_BELOW_8M) - GUARD_BYTES
            await env.driver.setup_queue(q, sq_log2=SQ_LOG2, cq_log2=SQ_LOG2)
            bases.append(env.driver.rings[q].sq_base)
        jobs = {q: [env.gen.hash_job(rng.choice([qm.MODE_SHA256, qm.MODE_SHA3_256]),
                                     rng.randint(0, 100))
                    for _ in range(2 << SQ_LOG2)]
                for q in range(cfg.num_queues)}
        await self.run_traffic(jobs, max_batch=8, max_gap=20)
        self.report(f"{self.get_type_name()} ({cfg.name}): SQ bases "
                    f"{', '.join(f'0x{b:x}' for b in bases)}; {env.cpl_sb.summary()}, "
                    f"{env.digest_sb.checked} digests checked")
