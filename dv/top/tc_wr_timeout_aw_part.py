"""Write bursts whose AW is taken part of the time-out after their last W beat, B late.

HceWrTimeoutBLateTest's rounds (tc_wr_timeout_b_late.py) with the memory front end holding each
chosen burst's AW for AW_WAIT_CYCLES = 128 aclk cycles (two ticks, half of WR_LIMIT) after its
last W handshake, its W taken at once, and its B held past the time-out. The later handshake is
then the AW, and the burst must time out WR_LIMIT to WR_LIMIT + 1 ticks after it (RAS unit
microarchitecture, "Response time-outs"; AMBA AXI and ACE Protocol Specification, section
A3.3.1): a count from the last W beat would end about two ticks early, outside the window. The
statuses, records, log, counters and the failed record write are checked as in the control.
"""

from tc_wr_timeout_aw_base import TIMEOUT_MIN
from tc_wr_timeout_b_late import HceWrTimeoutBLateTest


class HceWrTimeoutAwPartTest(HceWrTimeoutBLateTest):
    """AW taken half a time-out after WLAST, B late: the time-out counts from the AW."""

    AW_WAIT_CYCLES = TIMEOUT_MIN // 2
    CASE = "aw_part"
