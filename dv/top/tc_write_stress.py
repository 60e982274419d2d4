"""Write responses out of order and thousands of cycles late, with outputs cut into short bursts.

The memory answers each write burst 800 to 4,000 aclk cycles after its last W beat, picks the
next response at random among the due ones (out of order across IDs), and stalls AW, W and B
in runs of up to 4 cycles. Every queue gets short-output jobs whose output buffer crosses a
16-beat address block (the write DMA cuts it there, so every output is two short bursts),
SHAKE jobs whose output is three bursts in 18 beats (a few bytes, a whole 16-beat block, a few
bytes: two jobs' outputs of one core fit the write DMA's 32-beat source buffer as five bursts,
one more than its ready FIFO holds), and as many OP_NOP descriptors, whose records need no
output and so reach the completion writer at once. With every write slot waiting for a late
response, outputs and records pile up in the write DMA's per-source buffers and ready FIFOs:
a full ready FIFO that takes one more burst, a response matched to the wrong slot, or a record
written before its data's responses shows as a wrong or missing output or record (the memory
commits a burst's bytes only at its response) or a hang.

The test fails unless the write side reached the configuration's outstanding limit and at
least one response was returned out of order, so it cannot pass without the stress it is for.
"""

import hce_queue_model as qm
from hce_test_base import HceBaseTest

SHORT_MODES = qm.SHA2_MODES + qm.SHA3_MODES
BURST_BEATS = 16


class HceWriteStressTest(HceBaseTest):
    """Late, reordered write responses; outputs in many short bursts."""

    max_cycles = 240_000

    def _short_job(self, block):
        env = self.env
        mode = env.rng.choice(SHORT_MODES)
        digest = qm.DIGEST_BYTES[mode]
        out_len = env.rng.choice([0, env.rng.randint(2, digest)])
        size = out_len or digest
        # Start 1 to size - 1 bytes before the end of a 16-beat block.
        offset = block - env.rng.randint(1, size - 1)
        return env.gen.hash_job(mode, env.rng.randint(0, 200), out_len, dst_align=block,
                                dst_offset=offset)

    def _xof_job(self, block, beat):
        """A SHAKE job whose output is three bursts in 18 beats: a bytes before a 16-beat block
        boundary, the whole block, and b bytes after it (a and b 1 to a beat)."""
        env = self.env
        mode = env.rng.choice(qm.SHAKE_MODES)
        head = env.rng.randint(1, beat)
        tail = env.rng.randint(1, beat)
        return env.gen.hash_job(mode, env.rng.randint(0, 300), head + block + tail,
                                dst_align=block, dst_offset=block - head)

    async def body(self):
        env = self.env
        cfg = env.cfg
        block = BURST_BEATS * cfg.axi_bytes
        env.set_latency(read=(0, 20), write_resp=(800, 4000))
        env.set_backpressure(0.1, max_run=4, r=0.05, ar=0.05)
        env.wr.reorder = True
        per_queue = 6
        await self.setup_queues(sq_log2=4, cq_log2=4)
        jobs = {}
        for q in range(cfg.num_queues):
            jobs[q] = [self._short_job(block) if env.rng.random() < 0.5 else
                       self._xof_job(block, cfg.axi_bytes) for _ in range(per_queue)]
            jobs[q] += [env.gen.hash_job(qm.MODE_SHA256, 0, opcode=qm.OP_NOP)
                        for _ in range(per_queue)]
            env.rng.shuffle(jobs[q])
        await self.run_traffic(jobs, max_batch=6, max_gap=50)
        await env.driver.check_and_clear_irqs()
        name = self.get_type_name()
        self.report(f"{name} ({cfg.name}): {env.cpl_sb.summary()}, {env.digest_sb.checked} "
                    f"digests checked, {env.wr.bursts_done} write bursts, at most "
                    f"{env.wr.max_in_flight} in flight (limit {cfg.wr_outstanding}), "
                    f"{env.wr.reordered} responses out of order")
        if env.wr.max_in_flight < cfg.wr_outstanding:
            env.driver.errors.append(f"{name}: at most {env.wr.max_in_flight} write bursts were "
                                     f"in flight; the test needs the limit "
                                     f"{cfg.wr_outstanding}")
        if env.wr.reordered == 0:
            env.driver.errors.append(f"{name}: no write response was returned out of order")
