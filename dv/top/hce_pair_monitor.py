"""Pairing monitor: what every engine of hce_top was given and what its core compressed.

Observed per core, on eclk, never predicted:

* Job headers at hce_engine's job port (job_valid_i and job_ready_o, eng_job_t): queue,
  submission index, mode, lane and paired bit, with the eclk cycle of the handshake
  (architecture specification, "Engine job interface and dual-lane pairing").
* Job lane statuses at hce_engine's status port (sts_valid_o and sts_ready_i, eng_sts_t).
* SHA-224/256 block starts of the unified core with their lane mask: the core's per-lane
  block-take mask (bit l set: lane l's buffered block enters the compression that starts in
  this cycle), counted when the core runs the 32-bit (SHA-224/256) format. A start with both
  bits set is two blocks that ran paired; a start with one bit set is one block that ran alone.

The block-take mask and the format flag are signals inside hce_core (its ports carry no
block-start strobe); they are named once, in CORE_SIGNALS, and a missing one makes the monitor
raise at start, so a test that needs it fails instead of measuring nothing. Handshakes are
sampled in the middle of the eclk cycle, where the ports have settled; block starts on each
change of the take mask.
"""

from dataclasses import dataclass

import cocotb
from cocotb.simtime import get_sim_time
from cocotb.triggers import FallingEdge

from engine.eng_types import ENG_JOB, ENG_STS
from hce_tb_clock import ECLK_PERIOD_PS

# hce_core signals (instance u_core of each hce_engine): the block-take lane mask (nonzero in
# the cycle a block starts) and the 32-bit word format flag of the running pass.
CORE_SIGNALS = {"take": "buf_take", "w32": "w32_q"}
BOTH_LANES = 0b11


@dataclass
class HcePairHeader:
    """One job header accepted by an engine."""
    cycle: int
    core: int
    queue: int
    sq_index: int
    mode: int
    lane: int
    paired: int


@dataclass
class HcePairStatus:
    """One job lane status returned by an engine."""
    cycle: int
    core: int
    queue: int
    sq_index: int
    lane: int
    status: int


def eclk_cycle():
    return int(get_sim_time(unit="ps")) // ECLK_PERIOD_PS


class HcePairMonitor:
    """Headers, statuses and SHA-224/256 block starts of every core."""

    def __init__(self, dut, num_cores):
        self.dut = dut
        # The generate scope gen_core[c] is reached by its name: with public access limited
        # to a few signals the simulator does not present gen_core as an indexable array.
        self.engines = [dut[f"gen_core[{c}]"].u_engine for c in range(num_cores)]
        self.headers = []
        self.statuses = []
        self.starts = [[] for _ in range(num_cores)]   # per core: (eclk cycle, lane mask)
        self.tasks = []

    def _core_handles(self):
        handles = []
        for c, eng in enumerate(self.engines):
            core = eng.u_core
            found = {}
            for key, name in CORE_SIGNALS.items():
                try:
                    found[key] = getattr(core, name)
                except AttributeError as exc:
                    raise AssertionError(
                        f"pairing monitor: core {c} has no signal u_core.{name} (the block-take "
                        f"lane mask and the SHA-224/256 format flag are needed to count "
                        f"paired blocks)") from exc
            handles.append(found)
        return handles

    def start(self):
        if self.tasks:
            return
        for c, (eng, core) in enumerate(zip(self.engines, self._core_handles())):
            self.tasks.append(cocotb.start_soon(self._blocks(c, core["take"], core["w32"])))
            self.tasks.append(cocotb.start_soon(self._handshakes(
                eng.job_valid_i, eng.job_ready_o, eng.job_i,
                lambda word, c=c: self.headers.append(self._header(c, word)))))
            self.tasks.append(cocotb.start_soon(self._handshakes(
                eng.sts_valid_o, eng.sts_ready_i, eng.sts_o,
                lambda word, c=c: self.statuses.append(self._status(c, word)))))

    def stop(self):
        for task in self.tasks:
            task.cancel()
        self.tasks = []

    async def _blocks(self, c, take, w32):
        """The take mask is nonzero for one cycle per block start: each change to a nonzero
        value is one start."""
        while True:
            await take.value_change
            mask = int(take.value)
            if mask and int(w32.value):
                self.starts[c].append((eclk_cycle(), mask))

    async def _handshakes(self, valid, ready, payload, record):
        """Sampled in the middle of the eclk cycle (falling edge), where the engine's ports
        have settled: valid and ready high there is a handshake at the next rising edge.
        While valid is low the coroutine sleeps until it changes."""
        eclk = self.dut.eclk_i
        while True:
            await FallingEdge(eclk)
            if not int(valid.value):
                await valid.value_change
                continue
            if int(ready.value):
                record(int(payload.value))

    @staticmethod
    def _header(c, word):
        f = ENG_JOB.unpack(word)
        return HcePairHeader(eclk_cycle(), c, f["queue"], f["sq_index"], f["mode"], f["lane"],
                             f["paired"])

    @staticmethod
    def _status(c, word):
        f = ENG_STS.unpack(word)
        return HcePairStatus(eclk_cycle(), c, f["queue"], f["sq_index"], f["lane"],
                             f["status"])

    # ---- queries ----------------------------------------------------------------------------
    def mark(self):
        """A position in the observations, for counting from here on."""
        return (len(self.headers), len(self.statuses), [len(s) for s in self.starts])

    def block_counts(self, since=None, core=None):
        """(lane-blocks started, lane-blocks that ran paired) of SHA-224/256 since a mark."""
        total = paired = 0
        for c, starts in enumerate(self.starts):
            if core is not None and c != core:
                continue
            first = since[2][c] if since else 0
            for _, mask in starts[first:]:
                total += bin(mask).count("1")
                paired += 2 if mask == BOTH_LANES else 0
        return total, paired

    def pairs(self, since=None):
        """Header pairs issued together: (lane 0 header, lane 1 header) on one core, lane 0
        first and both with paired = 1, as the engine job interface gives a pair."""
        found = []
        first = since[0] if since else 0
        last = {}
        for hdr in self.headers[first:]:
            if hdr.paired and hdr.lane == 0:
                last[hdr.core] = hdr
            elif hdr.paired and hdr.lane == 1 and hdr.core in last:
                found.append((last.pop(hdr.core), hdr))
            else:
                last.pop(hdr.core, None)
        return found

    def lane_partners(self, since=None):
        """Jobs that ran in the two lanes of one core at the same time: (lane 0 header, lane 1
        header) of lane jobs (paired = 1) whose run times overlap. A job runs from its header,
        or from its lane's previous status if that came later, to its own status; a header pair
        and a lane job started beside a running one both count."""
        first_h = since[0] if since else 0
        first_s = since[1] if since else 0
        ends = {(s.core, s.queue, s.sq_index, s.lane): s.cycle for s in self.statuses[first_s:]}
        runs = {}
        for hdr in self.headers[first_h:]:
            if not hdr.paired:
                continue
            key = (hdr.core, hdr.lane)
            end = ends.get((hdr.core, hdr.queue, hdr.sq_index, hdr.lane))
            if end is None:
                continue
            prev = runs.get(key, [])
            start = max([hdr.cycle] + [e for _, _, e in prev])
            runs.setdefault(key, []).append((hdr, start, end))
        found = []
        for (core, lane), jobs in runs.items():
            if lane != 0:
                continue
            for a, a_start, a_end in jobs:
                for b, b_start, b_end in runs.get((core, 1), []):
                    if a_start < b_end and b_start < a_end:
                        found.append((a, b))
        return found

    def header_of(self, queue, sq_index, since=None):
        first = since[0] if since else 0
        for hdr in self.headers[first:]:
            if hdr.queue == queue and hdr.sq_index == sq_index:
                return hdr
        return None

    def partner_of(self, queue, sq_index, since=None):
        """The header paired with job (queue, sq_index), or None if it ran alone."""
        for a, b in self.pairs(since):
            if (a.queue, a.sq_index) == (queue, sq_index):
                return b
            if (b.queue, b.sq_index) == (queue, sq_index):
                return a
        return None

    def transitions(self, since=None):
        """Counts of lane-mask changes between consecutive block starts of one core:
        'break' (both lanes, then one) and 'form' (one lane, then both)."""
        counts = {"break": 0, "form": 0}
        for c, starts in enumerate(self.starts):
            first = since[2][c] if since else 0
            prev = None
            for _, mask in starts[first:]:
                if prev == BOTH_LANES and mask != BOTH_LANES:
                    counts["break"] += 1
                elif prev is not None and prev != BOTH_LANES and mask == BOTH_LANES:
                    counts["form"] += 1
                prev = mask
        return counts
