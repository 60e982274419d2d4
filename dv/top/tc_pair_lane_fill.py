"""Dual-lane SHA-256 rate with every lane filled: 24 queued 4 KiB jobs on eight queues, rounds.

The specification's target (Datacenter-RoT): SHA-256 in dual-lane mode at two 512-bit blocks
per 72 eclk cycles or fewer per core, whenever two eligible jobs are queued; a rate counts
every block the core compresses, the padding block included, in the steady state of
back-to-back 4 KiB jobs (architecture specification, "Cycle budgets"). Eligible jobs fill
every lane: a freed lane is reused at once, and an eligible job goes to an empty lane beside a
busy one (architecture specification, "Engine job interface and dual-lane pairing";
dispatcher microarchitecture, "Pick rules").

Each round starts from a reset of the block, with its own round seed, which draws the source
and destination addresses and the memory timing (read and write latency ranges per burst,
backpressure, beat interleaving of read bursts) and is printed. All eight queues are enabled
with 32-entry rings and weight 1; 24 OP_HASH SHA-256 descriptors of 4,096 bytes, FLAG_NO_PAIR
clear, descriptor i on queue i mod 8, are written to the rings first, then the eight SQ_TAIL
doorbells are written back to back. Sources and destinations are 64-byte aligned at random
positions, or at random byte offsets in the rounds that draw unaligned buffers.

What is measured: the four cores have eight lanes, so the 24 jobs are three per lane, and the
first eight records close the first wave (start-up included). From the simulation time at
which the eighth record reaches the memory (its write response) to that of the 24th, in eclk
cycles, the remaining 16 jobs of 65 blocks each (FIPS 180-4, section 5.1.1: 4,096 message
bytes and the padding block) are compressed; at the specification's rate the four cores need
at most 72 / 2 eclk cycles per block per core, that is 72 x (65 x 16) / (2 x 4) = 72 x 130
cycles. The round's figure is therefore the elapsed eclk cycles / (65 blocks x (3 - 1) jobs
per lane), in eclk cycles per block pair per core. Each round prints
`PERF top_pair_lane_fill_r<seed>_eclk_per_pair <value> eclk_cycles limit 72`, and the worst
round `PERF top_pair_lane_fill_eclk_per_pair <value> eclk_cycles limit 72`; any round above
72 fails the test. Per core, the compressions started in the measured interval with both lanes
and with one lane are printed (pairing monitor) to show where lanes ran empty.

Every digest is checked against hashlib (digest scoreboard) and every record against the
queue model. Round seeds: 1000 x HCE_SEED + 0 to 5 (HCE_SEED=1: rounds 1000 to 1005), or
the comma-separated list in HCE_LANE_FILL_ROUNDS, which reruns chosen rounds alone. A round
rerun alone repeats its stimulus and its clock phases exactly (the reset of each round starts
at the same point of the common aclk and eclk period), so its figure is repeated too.
"""

import os
import time

from cocotb.simtime import get_sim_time
from cocotb.triggers import Timer

import hce_queue_model as qm
from hce_pair_monitor import BOTH_LANES
from hce_pair_test_base import HcePairTestBase, sha256_blocks
from hce_tb_clock import ECLK_PERIOD_PS, HceTbClock
from hce_tb_memory import BUFFER_BASE

LIMIT = 72
JOBS = 24
MSG_BYTES = 4096
RING_LOG2 = 5                 # 32-entry rings
WEIGHT = 1
LANES_PER_CORE = 2
ROUNDS = 6
ROUND_SEED_STRIDE = 1000
# aclk cycles of one round (reset, set-up, 24 jobs, records): about 17,000 at 65 eclk cycles
# per block pair and 22,000 at 97; a round that needs more has hung.
ROUND_MAX_CYCLES = 40_000
MAX_IDLE = 20_000             # aclk cycles without a record: a hang
# Memory timing drawn per round: latency from the address handshake to the first read beat
# or the write response (aclk cycles, a range drawn per burst), backpressure probability.
LATENCY_LOW = (0, 40)
LATENCY_SPAN = (0, 40)
BACKPRESSURE = (0.0, 0.0, 0.02, 0.05, 0.1)
BACKPRESSURE_RUN = (1, 3)
INTERLEAVE_SHARE = 0.3
UNALIGNED_SHARE = 0.5
BUFFER_GAP = 8192             # a random gap of up to this many bytes before each buffer
ALIGN = 64
# The common period of aclk (2 ns) and eclk (2.5 ns): a round's reset starts at the same
# phase of it, so that a round rerun alone sees the same clock phases.
COMMON_PERIOD_PS = 10_000


def round_seeds():
    """The round seeds of this run: HCE_LANE_FILL_ROUNDS, else from HCE_SEED."""
    chosen = os.environ.get("HCE_LANE_FILL_ROUNDS", "").strip()
    if chosen:
        return [int(s) for s in chosen.split(",") if s.strip()]
    seed = int(os.environ.get("HCE_SEED", "1"))
    return [ROUND_SEED_STRIDE * seed + k for k in range(ROUNDS)]


def eclk_now():
    return int(get_sim_time(unit="ps")) / ECLK_PERIOD_PS


class HcePairLaneFillTest(HcePairTestBase):
    """Eclk cycles per block pair per core of 24 queued 4 KiB SHA-256 jobs, every lane."""

    max_cycles = 170_000

    async def pair_body(self):
        env = self.env
        name = self.get_type_name()
        seeds = round_seeds()
        self.report(f"{name} ({env.cfg.name}): round seeds {seeds} (rerun one alone with "
                    f"HCE_LANE_FILL_ROUNDS=<seed>)")
        self.records = []
        env.driver.record_listeners.append(
            lambda q, rec, cycle: self.records.append(eclk_now()))
        figures = {}
        for seed in seeds:
            figures[seed] = await env.watchdog.guard(self._round(seed), ROUND_MAX_CYCLES,
                                                     f"{name} round {seed}")
        worst = max(figures, key=figures.get)
        above = [s for s in seeds if figures[s] > LIMIT]
        self.report(f"{name} ({env.cfg.name}): {len(above)} of {len(seeds)} rounds above "
                    f"{LIMIT} (round seeds {above}); {env.cpl_sb.summary()}, "
                    f"{env.digest_sb.checked} digests checked")
        self.report(f"PERF top_pair_lane_fill_eclk_per_pair {figures[worst]:.2f} eclk_cycles "
                    f"limit {LIMIT}")

    async def _fresh_start(self, seed):
        """Reset the block at the common clock phase; reseed every random choice."""
        env = self.env
        env.driver.forget()
        await env.csr.master.wait()
        phase = HceTbClock.running[env.clk._path][1] % COMMON_PERIOD_PS
        wait = (phase - int(get_sim_time(unit="ps"))) % COMMON_PERIOD_PS
        if wait:
            await Timer(wait, unit="ps")
        await env.reset()
        # The memory model, the driver's ring offsets and the job generator share env.rng.
        env.rng.seed(seed)
        env.mem.next_free = BUFFER_BASE
        env.gen.next_tag = 1

    def _memory_timing(self):
        """Draw and apply this round's memory timing; return it as text."""
        env = self.env
        rng = env.rng
        timing = {}
        for what in ("read", "write"):
            low = rng.randint(*LATENCY_LOW)
            timing[what] = (low, low + rng.randint(*LATENCY_SPAN))
        env.set_latency(read=timing["read"], write=timing["write"])
        prob = rng.choice(BACKPRESSURE)
        run = rng.randint(*BACKPRESSURE_RUN)
        env.set_backpressure(prob, max_run=run)
        env.rd.interleave = rng.random() < INTERLEAVE_SHARE
        return (f"read latency {timing['read']}, write latency {timing['write']}, "
                f"backpressure {prob} (runs of 1 to {run}), read beats interleaved "
                f"{env.rd.interleave}")

    def _job(self, unaligned):
        """A SHA-256 job at a random position: a random gap before the source (the
        destination follows the source's guard band), both 64-byte aligned or each at a
        random byte offset."""
        env = self.env
        rng = env.rng
        env.mem.next_free += rng.randrange(0, BUFFER_GAP, ALIGN)
        src_offset = rng.randrange(ALIGN) if unaligned else 0
        dst_offset = rng.randrange(ALIGN) if unaligned else 0
        return env.gen.hash_job(qm.MODE_SHA256, MSG_BYTES, src_align=ALIGN, dst_align=ALIGN,
                                src_offset=src_offset, dst_offset=dst_offset)

    async def _round(self, seed):
        env = self.env
        drv = env.driver
        cfg = env.cfg
        name = self.get_type_name()
        start_wall = time.monotonic()
        start_cycle = HceTbClock.cycle()
        await self._fresh_start(seed)
        timing = self._memory_timing()
        unaligned = env.rng.random() < UNALIGNED_SHARE
        self.report(f"{name} ({cfg.name}): round {seed}: {timing}, "
                    f"{'unaligned' if unaligned else '64-byte aligned'} buffers")
        await self.setup_queues(sq_log2=RING_LOG2, cq_log2=RING_LOG2, weight=WEIGHT)
        nq = cfg.num_queues
        descs = [self._job(unaligned) for _ in range(JOBS)]
        first_record = len(self.records)
        since = self.mon.mark()
        for i, desc in enumerate(descs):
            drv.write_descriptor(i % nq, desc)
        for q in range(nq):
            await drv.doorbell(q)
        await drv.wait_all(max_idle=MAX_IDLE)
        times = self.records[first_record:]
        lanes = LANES_PER_CORE * cfg.num_cores
        if len(times) != JOBS:
            raise AssertionError(f"round {seed}: {len(times)} records observed for {JOBS} "
                                 f"descriptors")
        wave_end, last = times[lanes - 1], times[-1]
        blocks = sha256_blocks(MSG_BYTES)
        pairs_per_core = blocks * (JOBS // lanes - 1)
        figure = (last - wave_end) / pairs_per_core
        self.report(f"{name} ({cfg.name}): round {seed}: "
                    f"{last - wave_end:.0f} eclk cycles from record {lanes} to record {JOBS} "
                    f"/ ({blocks} x {JOBS // lanes - 1}) = {figure:.2f} eclk cycles per block "
                    f"pair per core; {self._lane_text(since, wave_end, last)}; "
                    f"{HceTbClock.cycle() - start_cycle} aclk cycles, "
                    f"{time.monotonic() - start_wall:.0f} s")
        self.report(f"PERF top_pair_lane_fill_r{seed}_eclk_per_pair {figure:.2f} eclk_cycles "
                    f"limit {LIMIT}")
        return figure

    def _lane_text(self, since, begin, end):
        """Per core: SHA-256 compressions started in [begin, end] with both lanes / one lane."""
        parts = []
        for c, starts in enumerate(self.mon.starts):
            inside = [mask for cycle, mask in starts[since[2][c]:] if begin <= cycle <= end]
            both = sum(1 for mask in inside if mask == BOTH_LANES)
            parts.append(f"core {c} {both}/{len(inside) - both}")
        return "compressions with both lanes/one lane " + ", ".join(parts)
