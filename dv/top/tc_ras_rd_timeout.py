"""Read responses that come late: the read DMA's response time-out.

TIMEOUT_CTRL is set to RD_LIMIT ticks of 2^4 aclk cycles. A burst's count starts at its own
AR handshake and restarts only at its own R beats (RAS unit microarchitecture, "Response
time-outs"), so a burst whose first beat waits behind other bursts' beats on the R channel
counts all that time. AXI4 lets a subordinate return bursts of different IDs in any order
(AMBA AXI and ACE Protocol Specification, "Transaction Identifiers and Ordering"), which
gives no bound on that wait; this test has the memory serve the ready bursts oldest first, so
that a burst's first beat comes at most the memory latency plus 16 beats of every other burst
in flight after its AR handshake, and RD_LIMIT is the smallest limit of at least 8 ticks whose
time-out (RD_LIMIT - 1 ticks at the least) is two ticks past that bound. The RAS unit
microarchitecture ("Response time-outs", "Quarantine") and the programming guide ("Errors,
isolation and recovery") give what is checked:

* the source read of one job on one queue is held for 3,000 cycles: that job ends
  ST_RD_TIMEOUT with 0 output bytes and the detail that the RAS model gives, {AXI_RD, TIMEOUT,
  queue, job_valid, the held burst's AXI ID} (RAS unit microarchitecture, "Job identity": a
  core lane's read error carries the AXI ID; the ID is the ARID of the burst that the memory
  held); every other job, on every queue, submitted while the response is held, ends ST_OK
  with its digest;
* one log record, the model's: AXI_RD TIMEOUT naming the job (queue, sq_index) and the held
  burst's AXI ID; AXI_CNT counts one time-out; RAS_CAUSE.TIMEOUT is set and STUCK is not;
* TIMEOUT_STATUS.RD_QUAR is 1 while the late response is out and 0 after it arrives; the
  read memory model finds no AXI ID reused while its burst is in flight;
* the block runs traffic on every queue after the late response.

The message is short (at most 40 bytes at a 256-byte boundary, one burst in both
configurations), so one slot is quarantined: Secure-boot has room for one (and two AXI read
credits, one of which the quarantine keeps).
"""

from cocotb.triggers import ClockCycles

import hce_queue_model as qm
import hce_ras_model as rm
from hce_ras_test_base import HceRasTestBase, LOG_SETTLE_CYCLES

RD_LIMIT_MIN = 8
WR_LIMIT = 0xFF
PRESCALE = 4
BURST_BEATS_MAX = 16       # beats of a read burst at most (read DMA microarchitecture)
R_PIPE_CYCLES = 2          # memory model: a beat's way from its R source to the handshake
MARGIN_TICKS = 2
LATE_CYCLES = 3000
MAX_READ_ID = 15


class HceRasRdTimeoutTest(HceRasTestBase):
    """A late read response: status, detail, log, counters, quarantine, block usable."""

    max_cycles = 23_000

    async def _timeout_status(self):
        value = await self.rd("TIMEOUT_STATUS")
        return value & 0x1F, (value >> 16) & 1

    async def _source_late(self, q):
        env = self.env
        await self.clear_all()
        records = []
        env.driver.record_listeners.append(lambda qq, rec, cyc: records.append((qq, rec)))
        # A burst never crosses a 16-beat boundary (read DMA microarchitecture): a message of
        # at most 40 bytes at a 256-byte boundary is one burst in both configurations.
        desc = env.gen.hash_job(qm.MODE_SHA256, env.rng.randint(1, 40), src_offset=0,
                                src_align=256)
        env.rd.held_ids.clear()
        env.rd.hold_responses(desc.src_addr, desc.src_len, LATE_CYCLES)
        exp = (await self.submit(q, [desc]))[0]
        exp.status = qm.ST_RD_TIMEOUT
        exp.out_bytes = 0
        exp.output = b""
        exp.irq = True
        await self.traffic_all()
        while exp.sq_index in env.model.queues[q].outstanding:
            await ClockCycles(env.clk, 50)
        quar, stuck = await self._timeout_status()
        self.expect_eq("RD_QUAR while the late response is out", quar, 1)
        self.expect_eq("STUCK", stuck, 0)
        await env.driver.wait_all()
        await ClockCycles(env.clk, LATE_CYCLES)
        env.rd.clear_holds()
        await ClockCycles(env.clk, 100)
        quar, _ = await self._timeout_status()
        self.expect_eq("RD_QUAR after the late response", quar, 0)
        held = [arid for arid, _ in env.rd.held_ids]
        if len(held) != 1 or held[0] > MAX_READ_ID:
            self.error(f"held bursts of AXI IDs {held}, expected one read burst")
        ras = rm.HceRasModel(env.cfg)
        ras.axi_error(rm.RAS_SRC_AXI_RD, rm.RAS_CLASS_TIMEOUT, (q, exp.sq_index),
                      axi_id=held[0] if held else 0)
        mine = [r for qq, r in records if qq == q and r.sq_index == exp.sq_index]
        if len(mine) != 1:
            self.error(f"q={q} index {exp.sq_index}: {len(mine)} records, expected 1")
        else:
            want = ras.expected_detail(q, exp.sq_index, qm.ST_RD_TIMEOUT)
            self.expect_eq(f"detail of {mine[0].describe()}", mine[0].detail, want)
        await ClockCycles(env.clk, LOG_SETTLE_CYCLES)
        ras.drain_log()
        want_log = [(r.err, r.sq_index) for r, _ in ras.log.records]
        log = await self.read_log()
        got = [(r.err, r.sq_index) for r, _ in log]
        if got != want_log:
            self.error(f"log {[(e.describe(), i) for e, i in got]}, expected "
                       f"{[(e.describe(), i) for e, i in want_log]}")
        self.expect_eq("AXI_CNT", await self.rd("AXI_CNT"), 1 << 16)
        cause = await self.rd("RAS_CAUSE")
        if not cause & rm.CAUSE["TIMEOUT"]:
            self.error(f"RAS_CAUSE 0x{cause:03x}: TIMEOUT not set")
        if cause & rm.CAUSE["AXI_STUCK"]:
            self.error(f"RAS_CAUSE 0x{cause:03x}: AXI_STUCK set with quarantine room")
        await self.traffic_all()
        await env.driver.wait_all()
        self.case_done("timeout_rd_late")

    def _rd_limit(self):
        """The smallest RD_LIMIT of at least RD_LIMIT_MIN ticks whose earliest time-out comes
        MARGIN_TICKS ticks after the latest first beat of a burst served oldest first."""
        env = self.env
        wait = (env.rd.latency[1] + R_PIPE_CYCLES
                + (env.cfg.rd_outstanding - 1) * BURST_BEATS_MAX)
        tick = 1 << PRESCALE
        return max(RD_LIMIT_MIN, -(-wait // tick) + MARGIN_TICKS + 1)

    async def body(self):
        env = self.env
        await self.start()
        # Ready bursts oldest first: the bound on a burst's first beat that _rd_limit uses.
        env.rd.reorder = False
        rd_limit = self._rd_limit()
        self.report(f"RD_LIMIT {rd_limit} ticks of {1 << PRESCALE} aclk cycles")
        await self.wr("TIMEOUT_CTRL", rd_limit | WR_LIMIT << 8 | PRESCALE << 16)
        await self._source_late(env.rng.randrange(env.cfg.num_queues))
        await self.wr("TIMEOUT_CTRL", rm.reg_reset(next(f for n, _, f in rm.RAS_REGS
                                                        if n == "TIMEOUT_CTRL")))
        await env.driver.check_and_clear_irqs()
        self.report(f"{self.get_type_name()} ({env.cfg.name}): {env.cpl_sb.summary()}")
