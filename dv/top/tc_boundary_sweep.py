"""Lengths near every block or rate boundary from 0 to 8 KiB, all modes, all queues at once.

The specification's acceptance for bulk jobs names every length within 9 bytes of a block or
rate boundary of 0 to 8 KiB. The full cross product (19 lengths at each of about 550
boundaries of seven block sizes, in sixteen modes) is some 10,000 jobs of 4 KiB on average,
too long for a simulation of the top level; this test spreads it instead:

* the boundaries k * B (B one of the seven block sizes: 64, 128, 72, 104, 136, 144, 168
  bytes; k = 0 .. 8192 / B) of one residue class of k modulo 4 (modulo 16 in the one-core
  Secure-boot configuration), the class drawn from the seed, so that four (sixteen) seeds
  together take every boundary; each is taken once, by the modes of that block size in turn
  (SHA-224, SHA-256; SHA-384, SHA-512, SHA-512/224, SHA-512/256; SHA3-512; SHA3-384;
  SHA3-256, SHAKE256, cSHAKE256; SHA3-224; SHAKE128, cSHAKE128), and the SHA-2 modes also
  take the boundary where the length field spills into an extra block;
* the offset d from the boundary, -9 to +9, steps through all nineteen values as k grows
  (d = (7 k + r) mod 19 - 9 with r drawn from the seed per block size), so that every offset
  occurs at about one boundary in nineteen of each block size and a different seed takes
  other offsets at each boundary.

SHAKE and cSHAKE draw random output lengths (1 to 600 bytes, including the rate and one past
it); cSHAKE draws random N and S. The lengths k = 0, 1, 2 with all nineteen offsets are
covered by HceBoundaryLengthsTest. Jobs go round the queues in random order, with random
backpressure and valid gaps on all five AXI4 channels.
"""

import hce_queue_model as qm
from hce_test_base import HceBaseTest

MAX_LEN = 8192
SPAN = 9
# Boundaries taken per run: every STRIDE-th block multiple, from a phase drawn from the seed.
STRIDE_MULTI_CORE = 4
STRIDE_ONE_CORE = 16


class HceBoundarySweepTest(HceBaseTest):
    """One length near each block or rate boundary up to 8 KiB, spread over modes."""

    max_cycles = 540_000

    def _lengths(self):
        """(mode, length) pairs of the sweep."""
        env = self.env
        rng = env.rng
        by_block = {}
        for mode in qm.HASH_MODES:
            by_block.setdefault(qm.BLOCK_BYTES[mode], []).append(mode)
        stride = STRIDE_MULTI_CORE if env.cfg.num_cores > 1 else STRIDE_ONE_CORE
        phase = rng.randrange(stride)
        pairs = []
        for block, modes in sorted(by_block.items()):
            r = rng.randrange(2 * SPAN + 1)
            for turn, k in enumerate(range(phase, MAX_LEN // block + 1, stride)):
                mode = modes[turn % len(modes)]
                d = (7 * k + r) % (2 * SPAN + 1) - SPAN
                length = k * block + d
                if 0 <= length <= MAX_LEN:
                    pairs.append((mode, length))
                if mode in qm.SHA2_MODES:
                    field = 8 if block == 64 else 16
                    spill = k * block + block - field + rng.randint(-1, 0)
                    if spill <= MAX_LEN:
                        pairs.append((mode, spill))
        return pairs

    def _out_len(self, mode):
        if mode not in qm.XOF_MODES:
            return 0
        rate = qm.BLOCK_BYTES[mode]
        return self.env.rng.choice([0, 1, rate, rate + 1, self.env.rng.randint(1, 600)])

    async def body(self):
        env = self.env
        cfg = env.cfg
        env.set_latency(read=(0, 16), write=(0, 16), write_resp=(0, 16))
        env.set_backpressure(0.1, max_run=3)
        env.rd.interleave = True
        pairs = self._lengths()
        await self.setup_queues(sq_log2=4, cq_log2=4)
        all_jobs = [env.gen.hash_job(mode, length, self._out_len(mode)) for mode, length in pairs]
        env.rng.shuffle(all_jobs)
        jobs = {q: all_jobs[q::cfg.num_queues] for q in range(cfg.num_queues)}
        self.report(f"{self.get_type_name()} ({cfg.name}): {len(all_jobs)} jobs, "
                    f"{sum(d.src_len for d in all_jobs)} message bytes")
        await self.run_traffic(jobs, max_batch=8, max_gap=0)
        self.report(f"{self.get_type_name()} ({cfg.name}): {env.cpl_sb.summary()}, "
                    f"{env.digest_sb.checked} digests checked")
