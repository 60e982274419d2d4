"""Helpers of the hce_pulse_sync tests: monitor, source driver, timing bounds, quiet wait.

Timing bounds come from the cell's interface: a transfer (four-phase request/acknowledge)
keeps the source busy for about 6 destination plus 6 source cycles, and its destination pulse
comes 2 to 3 destination cycles after the source edge that starts it. The tests allow more:
a whole transfer is taken as 8 destination plus 8 source cycles at the longest period the
jitter allows (each half period is period/2 +- jitter).
"""

import bisect

import cocotb
from cocotb.triggers import FallingEdge, ReadOnly, RisingEdge, Timer
from cocotb.utils import get_sim_time

from cc_util import JitterClock

# Destination edges allowed from the source edge that takes an event to the edge after which
# dst_pulse_o shows it (see Monitor.edges_after): 2 to 3 in the interface, 4 allowed here.
LATENCY_MIN = 2
LATENCY_MAX = 4


def now():
    return get_sim_time("ps")


def transfer_ps(sp, dp, jit):
    """Longest time of one whole transfer in ps: 8 destination plus 8 source cycles."""
    return 8 * (dp + 2 * jit) + 8 * (sp + 2 * jit)


def quiet_ps(sp, dp, jit):
    """Time without events or pulses after which the cell must be idle: a pending event would
    have started its transfer within one transfer and shown its pulse within the latency."""
    return transfer_ps(sp, dp, jit) + LATENCY_MAX * (dp + 2 * jit)


class Monitor:
    """Destination pulses: every destination cycle with dst_pulse_o high is one event.

    Back-to-back events are not distinguishable from a longer pulse, so a pulse of two cycles
    counts as two events; the tests compare these counts with the source events.
    """

    def __init__(self, dut):
        self.dut = dut
        self.edges = []          # dst rising-edge times (ps), in order
        self.src_edges = []      # src rising-edge times (ps), in order
        self.pulses = []         # index into edges of each edge after which dst_pulse_o was high
        self.errors = []

    async def run(self):
        while True:
            await RisingEdge(self.dut.dst_clk_i)
            await ReadOnly()
            self.edges.append(now())
            v = self.dut.dst_pulse_o.value
            if not v.is_resolvable:
                self.errors.append(f"dst_pulse_o is {v} at {self.edges[-1]} ps")
                continue
            if int(v):
                self.pulses.append(len(self.edges) - 1)

    async def run_src(self):
        while True:
            await RisingEdge(self.dut.src_clk_i)
            self.src_edges.append(now())

    def src_edges_between(self, t0, t1):
        """Source edges later than t0 and not later than t1."""
        return (bisect.bisect_right(self.src_edges, t1)
                - bisect.bisect_right(self.src_edges, t0))

    def edges_after(self, t0, pulse):
        """Destination edges later than t0 up to and including the edge that shows `pulse`
        (an index into self.pulses): 1 is the first destination edge after t0."""
        return self.pulses[pulse] - bisect.bisect_right(self.edges, t0) + 1

    def count_since(self, t0, min_edges=1):
        """Pulses shown at the min_edges-th destination edge after t0 or later."""
        first = bisect.bisect_right(self.edges, t0) + min_edges - 1
        return len(self.pulses) - bisect.bisect_left(self.pulses, first)

    def edges_between(self, t0, t1):
        """Destination edges later than t0 and not later than t1."""
        return bisect.bisect_right(self.edges, t1) - bisect.bisect_right(self.edges, t0)

    def last_pulse_ps(self):
        return self.edges[self.pulses[-1]] if self.pulses else 0


async def send(dut, n=1):
    """Drive src_pulse_i for n consecutive source cycles; return the taking edge times."""
    taken = []
    for _ in range(n):
        await FallingEdge(dut.src_clk_i)
        dut.src_pulse_i.value = 1
        await RisingEdge(dut.src_clk_i)
        taken.append(now())
    await FallingEdge(dut.src_clk_i)
    dut.src_pulse_i.value = 0
    return taken


async def src_cycles(dut, n):
    for _ in range(n):
        await RisingEdge(dut.src_clk_i)


async def quiet(mon, since, quiet_for, limit):
    """Wait until neither an event (at or before `since`) nor a destination pulse has been
    seen for `quiet_for` ps. Return False if pulses still come `limit` ps after `since`."""
    while True:
        latest = max(since, mon.last_pulse_ps())
        t = now()
        if t >= latest + quiet_for:
            return True
        if t - since > limit:
            return False
        await Timer(latest + quiet_for - t, unit="ps")


async def start(dut, rng):
    """Start both clocks, release both resets, start the monitor; return (src, dst, monitor)."""
    sclk = JitterClock(dut.src_clk_i, 10000, 0, rng)
    dclk = JitterClock(dut.dst_clk_i, 10000, 0, rng)
    dut.src_rst_ni.value = 0
    dut.dst_rst_ni.value = 0
    dut.src_pulse_i.value = 0
    await Timer(1, unit="ns")
    sclk.start()
    dclk.start()
    mon = Monitor(dut)
    cocotb.start_soon(mon.run())
    cocotb.start_soon(mon.run_src())
    await Timer(50, unit="ns")
    dut.src_rst_ni.value = 1
    dut.dst_rst_ni.value = 1
    await Timer(400, unit="ns")
    if mon.pulses:
        mon.errors.append("dst_pulse_o without a source pulse out of reset")
    return sclk, dclk, mon


def ratios(rng):
    """(source period, destination period, jitter) in ps: source faster, slower, near-equal,
    jittered, and three random ones."""
    fixed = [(10000, 10000, 0), (4000, 17000, 0), (17000, 4000, 0), (10000, 10700, 0),
             (3000, 29000, 300), (29000, 3000, 300), (9000, 11000, 1500)]
    return fixed + [(rng.randint(2500, 30000), rng.randint(2500, 30000), rng.randint(0, 800))
                    for _ in range(3)]


def set_ratio(sclk, dclk, sp, dp, jit):
    sclk.period_ps, dclk.period_ps = sp, dp
    sclk.jitter_ps = dclk.jitter_ps = jit
