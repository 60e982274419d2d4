"""Write response time-outs: the error log record names the job the time-out ended.

The rounds of HceWrTimeoutCountTest (tc_wr_timeout_count.py), with each log record checked
whole: RAS unit microarchitecture ("Error word and record"): job_valid 1 and the queue name
the job that the error ended, and the record's sq_index is that job's; so each AXI_WR TIMEOUT
record's word 0 equals the held job's detail and its sq_index the job's.
"""

from tc_wr_timeout_count import HceWrTimeoutCountTest


class HceWrTimeoutLogTest(HceWrTimeoutCountTest):
    """The log records of write time-outs name their jobs."""

    def check_log(self, name, log, wants):
        super().check_log(name, log, wants)
        got = sorted((r.err.pack(), r.sq_index) for r, _ in log)
        want = sorted(wants)
        if got != want:
            self.error(f"{name}: log (word 0, sq_index) {[(hex(w), i) for w, i in got]}, "
                       f"expected each held job's detail and sq_index "
                       f"{[(hex(w), i) for w, i in want]}")
