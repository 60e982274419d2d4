"""Cycle watchdog: a test body that does not finish within its aclk cycle budget has hung.

The budget is in aclk cycles, not wall-clock time, so a hang is reported the same way on a fast
or a slow machine, with the descriptors still outstanding.
"""

import cocotb
from cocotb.triggers import First

from hce_sw_driver import HceHang
from hce_tb_clock import HceClockCycles


class HceWatchdog:
    """Runs a coroutine under an aclk cycle budget."""

    def __init__(self, clk, describe):
        self.clk = clk
        self.describe = describe

    async def guard(self, coro, max_cycles, what):
        task = cocotb.start_soon(coro)
        await First(task, HceClockCycles(self.clk, max_cycles))
        if not task.done():
            task.cancel()
            raise HceHang(f"{what}: not finished after {max_cycles} aclk cycles (watchdog); "
                          f"outstanding: {self.describe()}")
        return task.result()
