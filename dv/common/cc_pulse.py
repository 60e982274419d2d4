"""Helpers of the hce_pulse_sync tests: a destination pulse monitor and a source pulse driver."""

import cocotb
from cocotb.triggers import FallingEdge, ReadOnly, RisingEdge, Timer
from cocotb.utils import get_sim_time

from cc_util import JitterClock


class Monitor:
    """Destination pulses: every destination cycle with dst_pulse_o high is one event.

    Back-to-back events are not distinguishable from a longer pulse, so a pulse of two cycles
    counts as two events; the tests compare these counts with the source pulses.
    """

    def __init__(self, dut):
        self.dut = dut
        self.edges = []          # dst edge times (ps)
        self.pulses = []         # dst edge index after which dst_pulse_o was high
        self.errors = []

    async def run(self):
        while True:
            await RisingEdge(self.dut.dst_clk_i)
            await ReadOnly()
            self.edges.append(get_sim_time("ps"))
            v = self.dut.dst_pulse_o.value
            if not v.is_resolvable:
                self.errors.append(f"dst_pulse_o is {v} at {self.edges[-1]} ps")
                continue
            if int(v):
                self.pulses.append(len(self.edges) - 1)


async def send(dut, n=1):
    """Drive src_pulse_i for n consecutive source cycles; return the taking edge times."""
    taken = []
    for _ in range(n):
        await FallingEdge(dut.src_clk_i)
        dut.src_pulse_i.value = 1
        await RisingEdge(dut.src_clk_i)
        taken.append(get_sim_time("ps"))
    await FallingEdge(dut.src_clk_i)
    dut.src_pulse_i.value = 0
    return taken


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
    await Timer(50, unit="ns")
    dut.src_rst_ni.value = 1
    dut.dst_rst_ni.value = 1
    await Timer(200, unit="ns")
    if mon.pulses:
        mon.errors.append("dst_pulse_o without a source pulse out of reset")
    return sclk, dclk, mon


def ratios(rng):
    """(source period, destination period, jitter) in ps: fixed cases and three random ones."""
    fixed = [(10000, 10000, 0), (4000, 17000, 0), (17000, 4000, 0), (10000, 10700, 0),
             (3000, 29000, 300), (29000, 3000, 300), (9000, 11000, 1500)]
    return fixed + [(rng.randint(2500, 30000), rng.randint(2500, 30000), rng.randint(0, 800))
                    for _ in range(3)]
