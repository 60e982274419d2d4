"""PERF_CTRL.CLEAR while the counters count: every counter restarts from 0 at the clear.

CSR periphery specification ("Performance counters"): PERF_CTRL.CLEAR (write 1, a one-cycle
pulse) clears every counter, also one that counts in the same cycle. A SHA-512 job of 4 KiB
keeps core 0 busy for thousands of cycles; once BUSY[0] has moved, CLEAR is written, and
BUSY[0] read back right after it must not exceed the aclk cycles from the start of the
CLEAR write to the end of the read. JOBS[0] must read 0 after the clear (the job has not
completed yet) and 1 once it has.
"""

import hce_queue_model as qm
from hce_tb_clock import HceTbClock
from tc_csr_perf import HceCsrPerfTest, PERF_CTRL, PERF_CLEAR, PERF_ENABLE, busy_addr, jobs_addr

JOB_BYTES = 4096


class HceCsrPerfClearTest(HceCsrPerfTest):
    """CLEAR in a cycle where BUSY[0] counts."""

    max_cycles = 40_000

    async def body(self):
        env = self.env
        csr = env.csr
        await self.setup_queues()
        job = env.gen.hash_job(qm.MODE_SHA512, JOB_BYTES)
        await env.driver.submit(0, [job])
        busy = 0
        for _ in range(2000):
            busy = await self._counter(busy_addr(0))
            if busy:
                break
        if not busy:
            self._error("BUSY[0] did not move while a 4 KiB SHA-512 job ran")
        start = HceTbClock.cycle()
        await csr.write(PERF_CTRL, PERF_ENABLE | PERF_CLEAR)
        after = await self._counter(busy_addr(0))
        elapsed = HceTbClock.cycle() - start
        if after > elapsed:
            self._error(f"BUSY[0] {after} right after CLEAR (from {busy}), more than the "
                        f"{elapsed} cycles since the CLEAR write started")
        jobs = await self._counter(jobs_addr(0))
        if jobs:
            self._error(f"JOBS[0] {jobs} after CLEAR while the only job runs, expected 0")
        await env.driver.wait_all()
        jobs = await self._counter(jobs_addr(0))
        if jobs != 1:
            self._error(f"JOBS[0] {jobs} once the job has completed, expected 1")
