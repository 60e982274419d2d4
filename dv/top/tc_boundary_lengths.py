"""Every message length within 9 bytes of a block or rate boundary, in every OP_HASH mode.

For each mode the lengths k * B + d (B the block size or rate, d from -9 to +9) and the lengths
around the point where the SHA-2 length field spills into an extra block are hashed, spread
over all queues, with light backpressure. The block multiples k run over 0, 1 and 2 in both
configurations.
"""

import hce_queue_model as qm
from hce_test_base import HceBaseTest


class HceBoundaryLengthsTest(HceBaseTest):
    """Padding corner cases of every mode."""

    max_cycles = 400_000

    async def body(self):
        env = self.env
        cfg = env.cfg
        env.set_latency(read=(0, 8), write=(0, 8))
        env.set_backpressure(0.1)
        blocks = (0, 1, 2)
        await self.setup_queues(sq_log2=5, cq_log2=5)
        all_jobs = []
        for mode in qm.HASH_MODES:
            for length in env.gen.boundary_lengths(mode, blocks):
                out_len = 0
                if mode in qm.XOF_MODES:
                    out_len = env.rng.choice([0, 16, qm.BLOCK_BYTES[mode] + 1])
                all_jobs.append(env.gen.hash_job(mode, length, out_len, n_len=0 if
                                                 env.rng.random() < 0.5 else None))
        env.rng.shuffle(all_jobs)
        jobs = {q: all_jobs[q::cfg.num_queues] for q in range(cfg.num_queues)}
        await self.run_traffic(jobs, max_batch=16, max_gap=0)
        self.report(f"{self.get_type_name()} ({cfg.name}): {len(all_jobs)} jobs, "
                    f"{env.cpl_sb.summary()}, {env.digest_sb.checked} digests checked")
