"""Clock generation for hce_top and the aclk cycle count that every timed check uses.

aclk runs at 500 MHz (2 ns) and eclk at 400 MHz (2.5 ns), the specification's clocks. The
aclk cycle number is derived from simulation time, so no coroutine has to count edges.
"""

from cocotb.clock import Clock
from cocotb.simtime import get_sim_time

ACLK_PERIOD_PS = 2000
ECLK_PERIOD_PS = 2500


class HceTbClock:
    """Starts both clocks; converts simulation time to aclk cycles."""

    @staticmethod
    def start(dut):
        """Start both clocks for one test (cocotb ends the clock tasks with the test)."""
        Clock(dut.aclk_i, ACLK_PERIOD_PS, unit="ps").start()
        Clock(dut.eclk_i, ECLK_PERIOD_PS, unit="ps").start()

    @staticmethod
    def cycle():
        return int(get_sim_time(unit="ps")) // ACLK_PERIOD_PS
