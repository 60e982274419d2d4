"""Clock generation for hce_top, the aclk cycle count that every timed check uses, and a cheap
wait for a number of clock cycles.

aclk runs at 500 MHz (2 ns) and eclk at 400 MHz (2.5 ns), the specification's clocks, except
in the groups of GROUP_CLOCKS, which run other periods that the integration guide allows ("Clocks
and resets": any ratio of the two frequencies, each clock at most at its rated one). The group is
the cocotb module the simulation runs, so every module that imports the periods below sees the
same clocks. The aclk cycle number is derived from simulation time, so no coroutine has to count
edges.

cocotb's ClockCycles wakes its coroutine at every edge it counts, which costs a Python call per
cycle for every waiter (the cycle watchdog, idle time-outs, memory latencies). HceClockCycles
ends at the same edge with three wake-ups: the first edge as ClockCycles counts it, a timer to
a quarter period before the last edge, then that edge. It relies on the clock being the free
running one that start() set going, and checks at both edges that the clock kept its period
and phase; on any other signal it counts edges as ClockCycles does.
"""

import os

from cocotb.clock import Clock
from cocotb.simtime import get_sim_time
from cocotb.triggers import ClockCycles, RisingEdge, Timer

# Group module -> (aclk period, eclk period) in ps, for the groups that do not run the
# specification's clocks. grp_key_slow_eclk: eclk 16 times slower than aclk (31.25 MHz), well
# below the rate at which records that need no engine can be accepted (see tc_key_slow_eclk).
# grp_ras_ovf: aclk 256 times slower than eclk (1.5625 MHz against 400 MHz), so that the key
# store's scrub reports come faster than its crossing drains (see tc_ras_ovf_cross).
GROUP_CLOCKS = {
    "grp_key_slow_eclk": (2000, 32000),
    "grp_ras_ovf": (640_000, 2500),
}
GROUP = os.environ.get("COCOTB_TEST_MODULES", "").split(",")[0]
ACLK_PERIOD_PS, ECLK_PERIOD_PS = GROUP_CLOCKS.get(GROUP, (2000, 2500))
# Waits of this many edges or fewer count edges one by one (no saving from the timer).
SHORT_WAIT_EDGES = 3


class HceTbClock:
    """Starts both clocks; converts simulation time to aclk cycles."""

    # Signal path -> (period in ps, time of a rising edge in ps) of the clocks start() runs.
    running = {}

    @classmethod
    def start(cls, dut):
        """Start both clocks for one test (cocotb ends the clock tasks with the test). Each
        starts high now, so its rising edges fall on now + k periods."""
        now = int(get_sim_time(unit="ps"))
        for signal, period in ((dut.aclk_i, ACLK_PERIOD_PS), (dut.eclk_i, ECLK_PERIOD_PS)):
            Clock(signal, period, unit="ps").start()
            cls.running[signal._path] = (period, now)

    @staticmethod
    def cycle():
        return int(get_sim_time(unit="ps")) // ACLK_PERIOD_PS


class HceClockCycles(ClockCycles):
    """ClockCycles(signal, num_cycles) on rising edges, ending at the same edge with few
    wake-ups when signal is a clock that HceTbClock.start() runs."""

    def _on_grid(self, period, phase, what):
        now = int(get_sim_time(unit="ps"))
        if (now - phase) % period:
            raise AssertionError(f"HceClockCycles: {self.signal._path} {what} at {now} ps is "
                                 f"off its {period} ps grid from {phase} ps: the clock did not "
                                 f"run free")
        return now

    async def _wait(self):
        clock = HceTbClock.running.get(self.signal._path)
        if clock is None or self.edge_type is not RisingEdge or \
                self.num_cycles <= SHORT_WAIT_EDGES:
            return await super()._wait()
        period, phase = clock
        edge = RisingEdge(self.signal)
        await edge
        first = self._on_grid(period, phase, "first edge")
        rest = self.num_cycles - 1
        await Timer(rest * period - period // 4, unit="ps")
        await edge
        if self._on_grid(period, phase, "last edge") != first + rest * period:
            raise AssertionError(f"HceClockCycles: {self.signal._path} missed edges of a "
                                 f"{self.num_cycles}-cycle wait")
        return self
