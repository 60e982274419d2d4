"""Write bursts whose AW is taken at once and whose B comes after the write time-out.

The control of HceWrTimeoutAwLateTest (tc_wr_timeout_aw_late.py): the memory takes the AW as
it comes and holds the burst's B for B_LATE_CYCLES (960) past its due cycle, so the burst
times out WR_LIMIT to WR_LIMIT + 1 ticks after the later of its AW and last W handshakes
(RAS unit microarchitecture, "Response time-outs"), measured to the rise of irq_err_o (the
base's allowances). Two rounds, each one job on a random queue with nothing else on the bus:

* output: a SHA-256 job, the B of its digest's first burst held. The job ends ST_WR_TIMEOUT
  with out_bytes 0 and the detail {AXI_WR, TIMEOUT, queue, job_valid, the held burst's AWID}
  (programming guide, "Error statuses" and "Error word"); the error log holds the RAS model's
  one record; AXI_CNT counts one time-out and no bus error; RAS_CAUSE.TIMEOUT is set and
  AXI_STUCK is not; TIMEOUT_STATUS.WR_QUAR is 1 until the late B and 0 after it.
* record: a SHA3-256 job, the B of its completion record's (first) write held: the programming
  guide's "Failed completion record": CQ_TAIL passes the slot, the record is lost, the job's
  output is in memory (hashlib), the queue halts with LAST_ERR ST_CPL_TIMEOUT, QERR.CPL_FAIL
  with CPL_FAIL_CNT 1, CPL_FAIL_IDX naming the slot and sq_index, the RAS model's AXI_CPL
  TIMEOUT record, RAS_CAUSE TIMEOUT and CPL_FAIL; RESTART lets the queue run a job again.
  irq_err_o must rise no earlier than WR_LIMIT ticks after the later handshake; its upper
  bound is not checked (the failed record's report path to the RAS unit has no specified
  latency).

Each round also reports where its error log record was written (RAS_TIME stamp), no limit.

AW_WAIT_CYCLES is 0 here (AW taken as it comes); HceWrTimeoutAwPartTest sets it to hold the
AW for part of the time-out after the W.
"""

from cocotb.triggers import ClockCycles

import hce_queue_model as qm
import hce_ras_model as rm
from hce_ras_test_base import LOG_SETTLE_CYCLES
from hce_tb_clock import HceTbClock
from tc_wr_timeout_aw_base import B_LATE_CYCLES, CPL_FAIL_IDX, QERR, HceWrTimeoutAwBase


class HceWrTimeoutBLateTest(HceWrTimeoutAwBase):
    """B held past the time-out: the time-out, counted from the later handshake."""

    max_cycles = 60_000
    # aclk cycles the AW is held after its burst's last W handshake (0: taken as it comes).
    AW_WAIT_CYCLES = 0
    CASE = "b_late"

    def _hold(self, start, length):
        self.env.wr.hold_responses(start, length, B_LATE_CYCLES)
        if self.AW_WAIT_CYCLES:
            self.front.hold(start, length, self.AW_WAIT_CYCLES)

    async def _release(self, name):
        """Wait for the late B, then WR_QUAR must be 0."""
        await ClockCycles(self.env.clk, B_LATE_CYCLES)
        self.env.wr.clear_holds()
        self.front.clear()
        await ClockCycles(self.env.clk, 100)
        self.expect_eq(f"{name}: TIMEOUT_STATUS.WR_QUAR after the late B", await self.quar(), 0)

    def _moment(self, name, start, length, since, upper=True):
        burst, later = self.later_handshake(name, start, length)
        self.later = later
        if burst is None:
            return None, None
        delay = self.check_moment(name, later, since, upper)
        if self.AW_WAIT_CYCLES and burst[3] - burst[4] < self.AW_WAIT_CYCLES:
            self.error(f"{name}: AW taken {burst[3] - burst[4]} cycles after the last W beat, "
                       f"expected at least {self.AW_WAIT_CYCLES}: the case did not happen")
        return burst, (burst[4], burst[3], delay)

    async def _check_log(self, name, ras):
        await ClockCycles(self.env.clk, LOG_SETTLE_CYCLES)
        ras.drain_log()
        want = [(r.err, r.sq_index) for r, _ in ras.log.records]
        lo, hi = await self.ras_time_offset()
        log = await self.read_log()
        got = [(r.err, r.sq_index) for r, _ in log]
        if log and self.later is not None:
            # Where the time-out's log record was written, for the report (no limit).
            stamp = log[0][0].time_stamp
            self.report(f"{name}: error log record written {stamp + lo - self.later} to "
                        f"{stamp + hi - self.later} cycles after the later handshake")
        if got != want:
            self.error(f"{name}: log {[(e.describe(), i) for e, i in got]}, expected "
                       f"{[(e.describe(), i) for e, i in want]}")
        self.expect_eq(f"{name}: AXI_CNT", await self.rd("AXI_CNT"), 1 << 16)

    async def _output(self):
        env = self.env
        q = env.rng.randrange(env.cfg.num_queues)
        name = f"{self.CASE}_output"
        records = await self.round_start(q)
        since = HceTbClock.cycle()
        desc, _ = self.job(qm.MODE_SHA256)
        # The burst of the digest's first byte: one quarantined burst, which Secure-boot's two
        # write slots allow.
        self._hold(desc.dst_addr, 1)
        exp = (await self.submit(q, [desc]))[0]
        self.wr_timeout_expected(exp)
        if not await self.wait_record(q, exp, name):
            return
        self.expect_eq(f"{name}: WR_QUAR while the late B is out", await self.quar(), 1)
        burst, seen = self._moment(name, desc.dst_addr, 1, since)
        mine = [r for r in records if r.sq_index == exp.sq_index]
        ras = rm.HceRasModel(env.cfg)
        if burst is not None and len(mine) == 1:
            self.check_detail(name, q, mine[0], burst[2])
            ras.axi_error(rm.RAS_SRC_AXI_WR, rm.RAS_CLASS_TIMEOUT, (q, exp.sq_index),
                          axi_id=burst[2])
        elif len(mine) != 1:
            self.error(f"{name}: {len(mine)} records for {desc.describe()}")
        await self._check_log(name, ras)
        cause = await self.rd("RAS_CAUSE")
        if not cause & rm.CAUSE["TIMEOUT"] or cause & rm.CAUSE["AXI_STUCK"]:
            self.error(f"{name}: RAS_CAUSE 0x{cause:03x}: expected TIMEOUT and not AXI_STUCK")
        await self._release(name)
        await env.driver.check_and_clear_irqs()
        self.report(f"{name}: q={q} (WLAST, AW, time-out delay from the later) = {seen}")
        self.case_done(name)

    async def _record(self):
        env = self.env
        model = env.model
        q = env.rng.randrange(env.cfg.num_queues)
        st = model.queues[q]
        name = f"{self.CASE}_record"
        await self.round_start(q)
        since = HceTbClock.cycle()
        desc, want = self.job(qm.MODE_SHA3_256)
        written = st.cq_written
        slot_addr = model.cq_slot_addr(q, written)
        slot = written % st.cq_size
        self._hold(slot_addr, qm.CPL_BYTES)
        exp = (await self.submit(q, [desc]))[0]
        if not await self.wait_tail(q, written + 1, name):
            return
        model.record_lost(q, exp.sq_index, qm.ST_WR_TIMEOUT)
        env.driver.skip_record(q)
        self.record_lost()
        self.check_output(name, desc, want)
        # A failed record reaches the RAS unit as the queue manager's report, which names the
        # completion slot (RAS unit microarchitecture, "Error sources", AXI_CPL), after the
        # write DMA's done and the completion writer: a path whose latency the specification
        # does not give, so only the time-out's lower bound is checked at irq_err_o here.
        _, seen = self._moment(name, slot_addr, qm.CPL_BYTES, since, upper=False)
        await ClockCycles(env.clk, 50)
        qerr = await env.csr.qread(q, QERR)
        idx = await env.csr.qread(q, CPL_FAIL_IDX)
        if not qerr & 1 or (qerr >> 8) & 0xFF != 1 or idx != (exp.sq_index << 16 | slot):
            self.error(f"{name}: QERR 0x{qerr:x} CPL_FAIL_IDX 0x{idx:08x}; expected CPL_FAIL, "
                       f"count 1, slot {slot}, sq_index {exp.sq_index}")
        ras = rm.HceRasModel(env.cfg)
        ras.axi_error(rm.RAS_SRC_AXI_CPL, rm.RAS_CLASS_TIMEOUT, (q, exp.sq_index),
                      cpl_slot=slot)
        await self._check_log(name, ras)
        cause = await self.rd("RAS_CAUSE")
        wanted = rm.CAUSE["TIMEOUT"] | rm.CAUSE["CPL_FAIL"]
        if cause & wanted != wanted:
            self.error(f"{name}: RAS_CAUSE 0x{cause:03x}, expected bits 0x{wanted:03x}")
        self.expect_eq(f"{name}: WR_QUAR while the late B is out", await self.quar(), 1)
        await self.restart_after_lost_record(q, qm.ST_CPL_TIMEOUT, name)
        await self._release(name)
        after, after_want = self.job(qm.MODE_SHA256)
        exp = (await self.submit(q, [after]))[0]
        if await self.wait_record(q, exp, f"{name} after RESTART"):
            self.check_output(f"{name} after RESTART", after, after_want)
        await env.driver.check_and_clear_irqs()
        self.report(f"{name}: q={q} slot {slot} (WLAST, AW, time-out delay from the later) = "
                    f"{seen}")
        self.case_done(name)

    async def body(self):
        env = self.env
        await self.setup()
        self.later = None
        await self._output()
        await self._record()
        await self.finish()
        self.report(f"{self.get_type_name()} ({env.cfg.name}): AW held {self.AW_WAIT_CYCLES} "
                    f"cycles after WLAST; {env.cpl_sb.summary()}")
