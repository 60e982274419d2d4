"""Pairing rate of sixteen queued 1 KiB SHA-256 jobs on one queue, over eight rounds.

The README's pairing figure (at least 90 % of sixteen queued 1 KiB SHA-256 jobs paired) and the
dispatcher microarchitecture ("Lone wait": a job whose partner has already been submitted
waits for it, so all sixteen should pair). Datacenter-RoT, the block idle at the start of
each round, 20-cycle memory, no backpressure, queue 0 alone with a 32-entry ring. In each of
eight rounds, sixteen OP_HASH SHA-256 descriptors of 1,024 bytes with sources and outputs at
addresses drawn from the seed (a random offset into a fresh 4 KiB page each) are written and
published with one SQ_TAIL write; PERF_PAIRED and PERF_PAIR_ELIG (CSR periphery
specification, "Performance counters": a pair adds 2 to both, a lone eligible job 1 to
PAIR_ELIG) are read before and after the round. PAIR_ELIG must rise by 16; the round's rate
is the rise of PAIRED over that of PAIR_ELIG. The line
`PERF top_pair_rate_min <percent> percent limit 90` gives the lowest round; below 90 the test
fails. Every digest is checked against hashlib (the digest scoreboard), every record against
the queue model. The seed is printed at the start (rerun with that HCE_SEED).
"""

import os

import hce_queue_model as qm
from hce_tb_clock import HceClockCycles
from hce_test_base import HceBaseTest
from tc_csr_perf import PAIR_ELIG, PAIRED

ROUNDS = 8
JOBS = 16
MSG_BYTES = 1024
RING_LOG2 = 5          # 32 entries
LATENCY = (20, 20)
LIMIT_PERCENT = 90
PAGE = 4096
IDLE_CYCLES = 200


class HcePairRateSeedsTest(HceBaseTest):
    """Lowest pairing rate of eight rounds of sixteen queued SHA-256 jobs."""

    max_cycles = 80_000

    async def _counter(self, addr):
        lo = await self.env.csr.read(addr)
        hi = await self.env.csr.read(addr + 4)
        return hi << 32 | lo

    def _job(self):
        env = self.env
        env.mem.skip_to_page(env.rng.randrange(64, PAGE))
        return env.gen.hash_job(qm.MODE_SHA256, MSG_BYTES)

    async def body(self):
        env = self.env
        cfg = env.cfg
        self.report(f"{self.get_type_name()} ({cfg.name}): seed HCE_SEED="
                    f"{os.environ.get('HCE_SEED', '1')} (rerun with that HCE_SEED)")
        env.set_latency(read=LATENCY, write=LATENCY)
        env.set_backpressure(0)
        await self.setup_queues(queues=[0], sq_log2=RING_LOG2, cq_log2=RING_LOG2)
        rates = []
        for rnd in range(ROUNDS):
            descs = [self._job() for _ in range(JOBS)]
            elig0 = await self._counter(PAIR_ELIG)
            paired0 = await self._counter(PAIRED)
            await env.driver.submit(0, descs)      # one SQ_TAIL write: the ring holds them all
            await env.driver.wait_all(max_idle=20_000)
            await HceClockCycles(env.clk, IDLE_CYCLES)
            elig = await self._counter(PAIR_ELIG) - elig0
            paired = await self._counter(PAIRED) - paired0
            if elig != JOBS:
                env.driver.errors.append(f"{self.get_type_name()}: round {rnd}: PAIR_ELIG rose "
                                         f"by {elig}, expected {JOBS} eligible jobs")
            rate = 100.0 * paired / elig if elig else 0.0
            rates.append(rate)
            self.report(f"{self.get_type_name()} ({cfg.name}): round {rnd}: PAIRED {paired} "
                        f"of PAIR_ELIG {elig} ({rate:.1f} %)")
        self.report(f"{self.get_type_name()} ({cfg.name}): rates {[f'{r:.1f}' for r in rates]}"
                    f", {env.cpl_sb.summary()}, {env.digest_sb.checked} digests checked")
        self.report(f"PERF top_pair_rate_min {min(rates):.2f} percent limit {LIMIT_PERCENT}")
