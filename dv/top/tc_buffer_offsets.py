"""Source and destination buffers at every byte offset of a beat, across pages and bursts.

Each job's source starts at byte offset s of a 16-byte beat and its output at offset d, with
(s, d) taken from two permutations of the sixteen offsets (d = s + 1 and d = 5 s + 3, mod
16): every source offset and every destination offset occurs twice, with two different
partners. Each buffer starts a random number of beats before a 4 KiB page
boundary, so that most sources and the long outputs cross a page (the DMAs must cut the burst
there) and every source longer than a 16-beat block crosses a burst boundary. Lengths run from
0 to 1,200 bytes with a few of 4 to 8 KiB (two page crossings); outputs are the fixed digests
of SHA-2 and SHA-3 and SHAKE outputs of up to 700 bytes. All queues run at once, with read
bursts out of order and interleaved, random latency and backpressure on every channel.
"""

import hce_queue_model as qm
from hce_test_base import HceBaseTest

PAGE = 4096
OFFSETS = 16
MODES = (qm.MODE_SHA256, qm.MODE_SHA512, qm.MODE_SHA3_256, qm.MODE_SHA3_512, qm.MODE_SHA384,
         qm.MODE_SHAKE128, qm.MODE_SHAKE256, qm.MODE_CSHAKE256)


class HceBufferOffsetsTest(HceBaseTest):
    """Every byte offset in a beat for source and destination, page and burst crossings."""

    max_cycles = 83_000

    def _page_offset(self, lane):
        """Offset within a page that is `lane` bytes past a 16-byte boundary and 1 to 40
        beats before the next page."""
        return PAGE - OFFSETS * self.env.rng.randint(1, 40) + lane

    def _job(self, src_lane, dst_lane, index):
        env = self.env
        rng = env.rng
        mode = MODES[index % len(MODES)]
        length = rng.randint(4096, 8192) if index % 9 == 4 else rng.randint(0, 1200)
        out_len = rng.randint(1, 700) if mode in qm.XOF_MODES else 0
        return env.gen.hash_job(mode, length, out_len, src_align=PAGE,
                                src_offset=self._page_offset(src_lane), dst_align=PAGE,
                                dst_offset=self._page_offset(dst_lane))

    async def body(self):
        env = self.env
        cfg = env.cfg
        env.set_latency(read=(0, 30), write=(0, 30), write_resp=(0, 40))
        env.set_backpressure(0.15, max_run=3)
        env.rd.interleave = True
        await self.setup_queues(sq_log2=4, cq_log2=4)
        # Two Latin squares: d = s + 1 and d = 5 s + 3 (mod 16), each over all sixteen s.
        pairs = [(s, (s + 1) % OFFSETS) for s in range(OFFSETS)]
        pairs += [(s, (5 * s + 3) % OFFSETS) for s in range(OFFSETS)]
        env.rng.shuffle(pairs)
        all_jobs = [self._job(s, d, i) for i, (s, d) in enumerate(pairs)]
        jobs = {q: all_jobs[q::cfg.num_queues] for q in range(cfg.num_queues)}
        await self.run_traffic(jobs, max_batch=4, max_gap=100)
        crossing = sum(1 for d in all_jobs
                       if d.src_len and d.src_addr // PAGE != (d.src_addr + d.src_len - 1) // PAGE)
        self.report(f"{self.get_type_name()} ({cfg.name}): {len(all_jobs)} jobs, {crossing} "
                    f"sources across a 4 KiB page, {env.cpl_sb.summary()}, "
                    f"{env.digest_sb.checked} digests checked")
