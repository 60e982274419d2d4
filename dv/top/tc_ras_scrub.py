"""Background scrubbing of the descriptor prefetch buffer at the top level.

RAS unit microarchitecture, "Scrubbing": while SCRUB_CTRL.ENABLE[PREFETCH] is 1 the scrubber
reads every bank word of a slot that holds a landed descriptor, one read per INTERVAL cycles,
in cycles the dispatch read leaves free; a corrected word is written back (SCRUB_STATUS.FIXED),
and its event is a PREFETCH CORR with job_valid = 0; PASS is set when the walk wraps.

The test keeps a descriptor idle in the buffer: the cores and the dispatcher are kept busy
with long SHA-512 jobs on queue 0, so a descriptor submitted on another queue lands and waits
for its dispatch read. The prefetch injector is armed for one bit on the next write (the
landing of that descriptor, or of one of queue 0's, equally idle) with INTERVAL = 16 and
RAS_CTRL.LOG_CORR = 1. Checked:

* DONE of INJ_PREFETCH, then SCRUB_STATUS.FIXED[PREFETCH] and PASS[PREFETCH] within the bound
  of a pass, while the target job has not been dispatched;
* CNT_PREFETCH counts one CORR and no UNCORR; one log record PREFETCH CORR, job_valid 0;
* every job then ends ST_OK with its digest, and CNT_PREFETCH still counts one: the dispatch
  read found the word written back (a word not fixed would count again at its dispatch).
"""

from cocotb.triggers import ClockCycles

import hce_queue_model as qm
import hce_ras_model as rm
from hce_ras_test_base import HceRasTestBase, CTRL_LOG_CORR, LOG_SETTLE_CYCLES

INTERVAL = 16
ENABLE_PREFETCH = 1 << 0
FIXED_PREFETCH = 1 << 16
PASS_PREFETCH = 1 << 0
LONG_BYTES = 8192


class HceRasScrubTest(HceRasTestBase):
    """An injected single-bit error in an idle prefetch entry, found and fixed by the scrubber."""

    max_cycles = 320_000

    async def body(self):
        env = self.env
        cfg = env.cfg
        await self.start(ring_log2=5)
        await self.clear_all()
        await self.wr("SCRUB_CTRL", 0)
        await self.wr("SCRUB_STATUS", 0xFFFFFFFF)
        await self.wr("RAS_CTRL", CTRL_LOG_CORR)
        # Enough long jobs to fill every core lane, the dispatcher and queue 0's prefetch slots.
        n_long = 4 * cfg.num_cores + 8
        await self.submit(0, [self.quiet_job(qm.MODE_SHA512, LONG_BYTES) for _ in range(n_long)])
        await ClockCycles(env.clk, 2000)
        target_q = cfg.num_queues - 1
        name = await self.arm_ram(rm.RAS_SRC_PREFETCH, [env.rng.randrange(cfg.axi_data_w)],
                                  on_read=False)
        exp = (await self.submit(target_q, [self.quiet_job(qm.MODE_SHA256, 64)]))[0]
        if not await self.wait_done(name, max_polls=100, step=20):
            self.error(f"{name}: DONE not set after the landing")
        await self.wr("SCRUB_CTRL", INTERVAL << 16 | ENABLE_PREFETCH)
        # A pass visits each of the buffer's words once: at most INTERVAL + 2 cycles each.
        words = cfg.num_queues * 4
        bound = words * (INTERVAL + 2) + 200
        status = 0
        for _ in range(bound // 20 + 1):
            status = await self.rd("SCRUB_STATUS")
            if status & FIXED_PREFETCH and status & PASS_PREFETCH:
                break
            await ClockCycles(env.clk, 20)
        self.expect_eq("SCRUB_STATUS (FIXED, PASS of the prefetch buffer)",
                       status & (FIXED_PREFETCH | PASS_PREFETCH), FIXED_PREFETCH | PASS_PREFETCH)
        if exp.sq_index not in env.model.queues[target_q].outstanding:
            self.error("the target job completed before the scrub: its entry was not idle")
        self.expect_eq("CNT_PREFETCH after the scrub", await self.rd("CNT_PREFETCH"), 1)
        await ClockCycles(env.clk, LOG_SETTLE_CYCLES)
        log = await self.read_log()
        got = [(r.err.src, r.err.cls, r.err.job_valid) for r, _ in log]
        if got != [(rm.RAS_SRC_PREFETCH, rm.RAS_CLASS_CORR, False)]:
            self.error(f"log {[r.err.describe() for r, _ in log]}, expected one PREFETCH CORR "
                       f"record with job_valid 0")
        await env.driver.wait_all()
        self.expect_eq("CNT_PREFETCH after every dispatch", await self.rd("CNT_PREFETCH"), 1)
        await self.wr("RAS_CTRL", 0)
        await self.wr("SCRUB_CTRL", rm.reg_reset(next(f for n, _, f in rm.RAS_REGS
                                                      if n == "SCRUB_CTRL")))
        await env.driver.check_and_clear_irqs()
        self.report(f"{self.get_type_name()} ({cfg.name}): {env.cpl_sb.summary()}")
