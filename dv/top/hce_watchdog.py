"""Cycle watchdog: a test body that does not finish within its aclk cycle budget has hung.

The budget is in aclk cycles, not wall-clock time, so a hang is reported the same way on a fast
or a slow machine, with the descriptors still outstanding. Two budgets apply: the test's own
(max_cycles) and what is left of the simulation's (HCE_SIM_CYCLES, aclk cycles of all the
tests of one simulation together, set by dv/top/test_top.py so that the simulation ends well
inside its wall-clock limit); the smaller one ends the body.
"""

import os

import cocotb
from cocotb.triggers import First

from hce_sw_driver import HceHang
from hce_tb_clock import HceClockCycles, HceTbClock

# aclk cycles of the whole simulation; 0 or unset: no simulation budget.
SIM_CYCLES = int(os.environ.get("HCE_SIM_CYCLES", "0") or 0)


class HceWatchdog:
    """Runs a coroutine under an aclk cycle budget."""

    def __init__(self, clk, describe):
        self.clk = clk
        self.describe = describe

    async def guard(self, coro, max_cycles, what):
        budget = max_cycles
        why = f"its budget of {max_cycles} aclk cycles"
        if SIM_CYCLES:
            left = SIM_CYCLES - HceTbClock.cycle()
            if left < budget:
                budget = max(left, 1)
                why = (f"the simulation's budget of {SIM_CYCLES} aclk cycles for all its tests "
                       f"(HCE_SIM_CYCLES; {budget} left when the test started)")
        task = cocotb.start_soon(coro)
        await First(task, HceClockCycles(self.clk, budget))
        if not task.done():
            task.cancel()
            raise HceHang(f"{what}: not finished within {why} (watchdog, aclk cycle "
                          f"{HceTbClock.cycle()}); outstanding: {self.describe()}")
        return task.result()
