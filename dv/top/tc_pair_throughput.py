"""Dual-lane SHA-256 throughput at the top level: eclk cycles per block pair per core.

Sixteen 4 KiB SHA-256 jobs (two on each queue of Datacenter-RoT, all written before any
doorbell, so that at least eight run concurrently) with 20-cycle memory and no backpressure.
Per core, the pairing monitor gives the eclk cycle of every SHA-224/256 block start and its
lane mask; the steady-state figure of a core is the eclk cycles from its first to its last
block start divided by the block pairs started in between (lane-blocks / 2, so a block that
runs alone costs a whole compression). The worst core is reported as
`PERF top_sha256x2_cycles_per_block_pair <value> eclk_cycles limit 72` (the specification's
two 512-bit blocks per 72 eclk cycles per core); above the limit the test fails.
"""

import hce_queue_model as qm
from hce_pair_test_base import HcePairTestBase

LIMIT = 72
JOBS_PER_QUEUE = 2
MSG_BYTES = 4096


class HcePairThroughputTest(HcePairTestBase):
    """Cycles per two SHA-256 blocks per core, steady state."""

    max_cycles = 34_000

    async def pair_body(self):
        env = self.env
        await self.prepare(latency=(20, 20), backpressure=0, ring_log2=3)
        since, _ = await self.run_queued(
            lambda i: env.gen.hash_job(qm.MODE_SHA256, MSG_BYTES, src_offset=0),
            JOBS_PER_QUEUE * env.cfg.num_queues, max_idle=30_000)
        figures = []
        for c in range(env.cfg.num_cores):
            starts = self.mon.starts[c][since[2][c]:]
            if len(starts) < 2:
                raise AssertionError(f"core {c}: {len(starts)} SHA-256 block starts observed; "
                                     f"every core must run the workload")
            cycles = starts[-1][0] - starts[0][0]
            blocks = sum(bin(mask).count("1") for _, mask in starts[:-1])
            figures.append(2.0 * cycles / blocks)
            self.report(f"{self.get_type_name()}: core {c}: {len(starts)} block starts, "
                        f"{blocks} lane-blocks in {cycles} eclk cycles: "
                        f"{figures[-1]:.2f} cycles per block pair")
        self.report(f"{self.get_type_name()} ({env.cfg.name}): {env.cpl_sb.summary()}, "
                    f"{env.digest_sb.checked} digests checked")
        self.perf("top_sha256x2_cycles_per_block_pair", max(figures), "eclk_cycles", LIMIT,
                  at_least=False)
