"""Base test of the engine: builds the environment, resets, runs `body`, drains and checks.

Every engine test derives from it and writes `body`. Helpers build job items with unique ids
and the model's expectation, send them through the sequencer and wait for their statuses.
Failures of the agents' own checks, a ras_parity_err_o pulse with no parity injection, fewer
pulses than injections, and jobs left without status fail the test in check_phase.

Seed: the class's SEED, or the environment variable HCE_SEED where it is set; it is printed at
the start, so that a failing run can be repeated with HCE_SEED=<seed>.

Total cycle budget: besides the drain watchdog (which restarts on every handshake), the whole
test must end within a budget of eclk cycles counted from the start and never restarted. It
grows only with the work the test sends (a fixed base, plus per job lane a fixed amount and a
number of cycles per stream, output and key byte, scaled by the stall settings in force when
the job is sent). A test past its budget fails at once; so does one whose output runs more
than RUNAWAY_BYTES past the expected length (the scoreboard flags the first byte past it).
"""

import logging
import os
import random

import cocotb
from cocotb.triggers import ClockCycles, First, RisingEdge
from pyuvm import uvm_test

from model import hce_hash_model as hm
from eng_env import EngEnv
from eng_job_item import EngJobItem
from eng_job_seq import EngJobSeq
from eng_scoreboard import RUNAWAY_BYTES

# Total cycle budget (see the module text).
BUDGET_BASE = 40000         # reset, drains, idle checks and the waits of the fault tests
BUDGET_PER_JOB = 400        # per job lane sent: header, key, passes, squeeze, status
BUDGET_PER_BYTE = 2         # per stream, output and key byte of a job lane
BUDGET_MARGIN = 1.5         # on top of the stall scaling
BUDGET_POLL = 64            # cycles between checks of the budget
IDLE_GAP_MAX = 20           # longest idle gap of idle_gaps() and send_spaced()
IDLE_GAP_PROB = 0.3         # chance of a stream pause before a beat in idle_gaps()
ABORT_LANES = 2             # bits of abort_i: one per job lane
ABORT_BLOCK_BEATS = 8       # full 8-byte beats per SHA-224/256 block (abort_case)


class EngBaseTest(uvm_test):
    SEED = 1  # stimulus seed of HCE_SEED=1; each further HCE_SEED adds 1000

    def build_phase(self):
        self.env = EngEnv("env", self)
        self.seed_index = int(os.environ.get("HCE_SEED", "1"))
        self.seed = self.SEED + 1000 * (self.seed_index - 1)
        self.rng = random.Random(self.seed)
        self.next_index = 0
        self.budget = BUDGET_BASE

    def connect_phase(self):
        # Every output beat also goes to the scoreboard, so that bytes past the expected
        # length are flagged while the stream is still open (a stream that never ends).
        self.env.out_mon.beat_ap.connect(self.env.sb.beat_export)

    def end_of_elaboration_phase(self):
        self.set_logging_level_hier(logging.WARNING)
        self.env.cfg.seed = self.seed
        print(f"{type(self).__name__}: stimulus seed {self.seed} (rerun with "
              f"HCE_SEED={self.seed_index})", flush=True)
        self.configure(self.env.cfg)

    def configure(self, cfg):
        """Tests change the stall and backpressure settings here."""

    async def run_phase(self):
        self.raise_objection()
        try:
            await self.env.start()
            work = cocotb.start_soon(self._work())
            watch = cocotb.start_soon(self._budget_watch())
            await First(work.complete, watch.complete)
            if work.done():
                watch.cancel()
                work.result()  # an exception of the body fails the test here
            else:
                work.cancel()
        finally:
            self.drop_objection()

    async def _work(self):
        await self.body()
        await self.env.drain()

    async def _budget_watch(self):
        """End the test when the total cycle budget is spent or an output runs away."""
        env = self.env
        while True:
            await ClockCycles(env.dut.clk_i, BUDGET_POLL)
            if env.sb.runaway:
                env.sb.error(f"cycle {env.cycle}: output ran {RUNAWAY_BYTES} bytes past the "
                             f"expected length; test ended")
                return
            if env.cycle > self.budget:
                pend = env.sb.pending()
                first = pend[0].describe() if pend else "none"
                env.sb.error(f"cycle {env.cycle}: total cycle budget of {self.budget} cycles "
                             f"spent; test ended with {len(pend)} job lanes without status "
                             f"(oldest: {first})")
                return

    def job_budget(self, item):
        """Cycles that `item` adds to the total budget, scaled by the present stalls."""
        cfg = self.env.cfg
        stall = max(cfg.dat_gap_prob, cfg.out_stall_prob, cfg.sts_stall_prob,
                    cfg.job_gap_prob, cfg.key_req_stall_prob)
        scale = BUDGET_MARGIN / (1.0 - min(stall, 0.9))
        # A burst lasts burst_max / 2 cycles on average.
        scale *= 1.0 + (cfg.out_burst_prob + cfg.dat_burst_prob) * cfg.burst_max / 2
        out = item.out_len
        if not out and item.mode in hm.VALID_MODES:
            out = hm.digest_bytes(item.mode)
        nbytes = len(item.stream()) + out + len(item.key)
        return int((BUDGET_PER_JOB + cfg.key_latency_max + BUDGET_PER_BYTE * nbytes) * scale)

    async def body(self):
        raise NotImplementedError

    def check_phase(self):
        print(f"{type(self).__name__}: {self.env.sb.summary()}, {self.env.cycle} cycles of a "
              f"budget of {self.budget}, seed {self.seed}", flush=True)
        errors = self.env.key_rsp.errors + self.env.out_mon.errors
        inj = self.env.parity_injections
        if self.env.ras_errors and not inj:
            errors.append(f"ras_parity_err_o pulsed {self.env.ras_errors} times with no "
                          f"injection")
        if self.env.ras_errors < inj:
            errors.append(f"ras_parity_err_o pulsed {self.env.ras_errors} times for {inj} "
                          f"parity injections")
        if errors:
            raise AssertionError(f"{len(errors)} agent errors:\n" + "\n".join(errors[:20]))

    # ------------------------------------------------------------------------------------
    # Helpers
    # ------------------------------------------------------------------------------------
    def rand_bytes(self, n):
        return self.rng.randbytes(n)

    def job(self, mode, msg_len=None, msg=None, opcode=None, **kw):
        """A job item with a fresh id; OP_MAC for KMAC modes unless told otherwise."""
        if msg is None:
            msg = self.rand_bytes(msg_len)
        if opcode is None:
            opcode = hm.OP_MAC if mode in hm.KMAC_MODES else hm.OP_HASH
        if mode in hm.KMAC_MODES and "n" not in kw:
            kw["n"] = b"KMAC"  # SP 800-185 section 4.3: cSHAKE's N for KMAC
        self.next_index += 1
        kw.setdefault("queue", self.next_index % 8)
        kw.setdefault("sq_index", self.next_index & 0xFFFF)
        kw.setdefault("core", self.env.sb.core)
        return EngJobItem(f"job{self.next_index}", opcode=opcode, mode=mode, msg=msg, **kw)

    def pair(self, mode0, len0, mode1, len1, **kw):
        """A dual-lane pair: lane 0's header first, both with paired = 1."""
        a = self.job(mode0, len0, lane=0, paired=1, **kw)
        b = self.job(mode1, len1, lane=1, paired=1, **kw)
        return [a, b]

    async def send(self, items):
        for item in items:
            self.budget += self.job_budget(item)
        await EngJobSeq("seq", items).start(self.env.seqr)

    @staticmethod
    def idle_gaps(cfg):
        """No stalls but random stream pauses: before a beat, with probability IDLE_GAP_PROB,
        1 to IDLE_GAP_MAX idle cycles (uniform). Tests add output stalls on top."""
        cfg.no_stalls()
        cfg.full_beats = False
        cfg.dat_burst_prob = IDLE_GAP_PROB
        cfg.burst_max = IDLE_GAP_MAX

    async def send_spaced(self, items, gap_max=IDLE_GAP_MAX):
        """Send `items` one by one, each header offered 0 to `gap_max` idle cycles (uniform)
        after the previous one was accepted; a gap of 0 queues it right behind."""
        env = self.env
        edge = RisingEdge(env.dut.clk_i)
        for item in items:
            gap = self.rng.randint(0, gap_max)
            if gap:
                while env.job_drv.busy():  # every earlier header accepted
                    await edge
                await ClockCycles(env.dut.clk_i, gap)
            await self.send([item])

    async def run_jobs(self, items, drain=True):
        await self.send(items)
        if drain:
            await self.env.drain()

    def report_perf(self, metric, value, limit):
        """Print `PERF <metric> <value> eclk_cycles limit <limit>` and keep it in a file of the
        build folder; a value above the specification's limit fails the test."""
        line = f"PERF {metric} {value:.2f} eclk_cycles limit {limit}"
        print(line, flush=True)
        with open(f"perf_{metric}.txt", "w", encoding="ascii") as fh:
            fh.write(line + "\n")
        if value > limit:
            self.env.sb.error(f"{line}: above the limit")

    def entry_of(self, item):
        """The scoreboard entry of an accepted item; None if a reset dropped it."""
        return next((e for e in self.env.sb.done + self.env.sb.entries if e.item is item),
                    None)

    async def steady_state_perf(self, groups, blocks_per_group, metric, limit):
        """Run `groups` (lists of items, one job or one dual-lane pair each) back to back
        with no stalls and report the cycles per block in steady state: from the rising
        edge that accepts the last output beat of the first group to the edge that accepts
        the last output beat of the last group, divided by the blocks of the groups after
        the first (`blocks_per_group` each). The first group fills the pipeline; each later
        group's period is one whole job (or pair) including its padding block, squeeze and
        status, so the figure is per block on back-to-back jobs of that size."""
        items = [it for grp in groups for it in grp]
        await self.run_jobs(items)
        ends = []
        for grp in groups:
            entries = [self.entry_of(it) for it in grp]
            if any(e is None or e.out_last_cycle is None for e in entries):
                self.env.sb.error(f"{metric}: a job produced no output; no figure")
                return None
            ends.append(max(e.out_last_cycle for e in entries))
        if any(b <= a for a, b in zip(ends, ends[1:])):
            self.env.sb.error(f"{metric}: groups finished out of order: {ends}")
            return None
        value = (ends[-1] - ends[0]) / (blocks_per_group * (len(groups) - 1))
        self.report_perf(metric, value, limit)
        return value

    # ------------------------------------------------------------------------------------
    # Per-lane abort (architecture specification, "Engine job interface and dual-lane
    # pairing", Abort)
    # ------------------------------------------------------------------------------------
    async def abort_lanes(self, mask):
        """Pulse abort_i with `mask` for one cycle. Every accepted job lane in a lane of the
        mask must end with ST_ABORTED and no output, or, for an output that is open, with
        that output closed and zero after the abort (EngScoreboard.expect_cut); the others
        are unchanged."""
        env = self.env
        dut = env.dut
        if len(dut.abort_i) < ABORT_LANES:
            env.sb.error(f"abort_i has {len(dut.abort_i)} bit: the engine job interface's "
                         f"per-lane abort needs one bit per lane; no abort sent")
            return False
        pkt = env.out_mon.packet
        cut = None
        if pkt is not None and (mask >> pkt.lane) & 1:
            cut = env.sb.output_entry(pkt.lane)
        hit = [e for e in env.sb.pending() if (mask >> e.lane) & 1 and e is not cut]
        env.sb.expect_status(hit, hm.ST_ABORTED)
        if cut is not None:
            env.sb.expect_cut(cut, len(pkt.data))
        if mask & 1:
            env.key_rsp.abort()
        dut.abort_i.value = mask
        await RisingEdge(dut.clk_i)
        dut.abort_i.value = 0
        return True

    async def abort_case(self, items, lane, mask, follow_lane=None):
        """Send `items`, wait until every header is accepted and lane `lane` has sent a beat
        count inside a block (full beats: not a multiple of ABORT_BLOCK_BEATS), abort `mask`,
        send lone paired jobs for `follow_lane` at once, then drain."""
        env = self.env
        drv = env.dat_drv[lane]
        start = drv.beats_sent
        stop = start + ABORT_BLOCK_BEATS * self.rng.randrange(1, 5) + \
            self.rng.randrange(1, ABORT_BLOCK_BEATS)
        await self.send(items)

        def ready():  # with every header accepted, none is offered at the abort
            return not env.job_drv.busy() and drv.beats_sent >= stop
        ok = await env.wait_until(ready, 20000, f"every header accepted and beat {stop} of lane "
                                                f"{lane}")
        if ok:
            print(f"cycle {env.cycle}: abort_i = {mask:#04b} at beat {drv.beats_sent} of lane "
                  f"{lane}; " + ", ".join(it.convert2string() for it in items), flush=True)
            ok = await self.abort_lanes(mask)
        if ok and follow_lane is not None:
            await self.send([self.job(hm.MODE_SHA256, self.rng.randrange(0, 300),
                                      lane=follow_lane, paired=1) for _ in range(3)])
        await env.drain()

    def lane_pair(self, len0, len1, m0=hm.MODE_SHA256, m1=hm.MODE_SHA256):
        return self.pair(m0, len0, m1, len1)

    async def after_abort(self):
        """Normal work after an abort: a pair, lone paired jobs and whole-core jobs."""
        items = self.lane_pair(self.rng.randrange(0, 400), self.rng.randrange(0, 400))
        items += [self.job(hm.MODE_SHA224, 90, lane=1, paired=1),
                  self.job(hm.MODE_SHA512, 200), self.job(hm.MODE_SHA3_256, 150)]
        await self.run_jobs(items)

    async def b2b_perf(self, mode, msg_len, count, metric, limit, paired=False):
        """Back-to-back one-block jobs (dual-lane pairs where `paired`), each a new job: the
        steady-state cycles per job (or pair) between output completions."""
        if paired:
            groups = [self.pair(mode, msg_len, mode, msg_len) for _ in range(count)]
        else:
            groups = [[self.job(mode, msg_len)] for _ in range(count)]
        return await self.steady_state_perf(groups, 1, metric, limit)

    def lane_mix(self, groups, lane_job, other_job, lone_share=0.5):
        """`groups` random groups: a lone lane job in a random lane (`lone_share`), a dual-lane
        pair (one quarter), or `other_job(length)`; lane_job(lane, length) builds a lane job.
        Lengths up to 130 or up to 1,200 bytes."""
        rng = self.rng
        items = []
        for _ in range(groups):
            pick = rng.random()
            length = rng.choice([rng.randrange(0, 130), rng.randrange(0, 1200)])
            if pick < lone_share:
                items.append(lane_job(rng.randrange(2), length))
            elif pick < 0.75:
                items += [lane_job(0, length), lane_job(1, rng.randrange(0, 1200))]
            else:
                items.append(other_job(length))
        return items

    @staticmethod
    def boundary_lengths(block, extra=()):
        """Every length within 9 bytes of 0, one block and two blocks, plus `extra`."""
        lens = set(range(0, 10))
        for b in (block, 2 * block):
            lens.update(range(b - 9, b + 10))
        lens.update(extra)
        return sorted(x for x in lens if x >= 0)
