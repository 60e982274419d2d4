"""Write responses that come late or never: the write DMA's response time-out.

TIMEOUT_CTRL is set to WR_LIMIT = 8 ticks of 2^4 aclk cycles (128 to 144 cycles). The RAS
unit microarchitecture ("Response time-outs"):

* an output write whose B is held for 3,000 cycles: the job ends ST_WR_TIMEOUT with 0 output
  bytes and the detail {AXI_WR, TIMEOUT, queue, job_valid, the burst's AXI ID}; one log record
  AXI_WR TIMEOUT; AXI_CNT counts one time-out; RAS_CAUSE.TIMEOUT; TIMEOUT_STATUS.WR_QUAR is 1
  while the slot waits for its late B and 0 after it; the AXI ID is not reused meanwhile (the
  write memory model's ID check); every other job, on every queue, ends ST_OK, and the block
  runs traffic afterwards;
* a completion-record write whose B never comes: the record is lost as a failed record write
  (CQ_TAIL passes it, the programming model's accounting), one log record AXI_CPL TIMEOUT,
  RAS_CAUSE.CPL_FAIL, the slot stays quarantined (WR_QUAR 1), the queue halts with LAST_ERR
  ST_CPL_TIMEOUT until RESTART, and the block still runs traffic on its remaining slots
  (STATUS.IDLE stays 0 while a burst is on the bus).

RD_LIMIT is set to 0 (off) here; the read time-out is tc_ras_rd_timeout's.
"""

import cocotb
from cocotb.triggers import ClockCycles

import hce_queue_model as qm
import hce_ras_model as rm
from hce_ras_test_base import HceRasTestBase, LOG_SETTLE_CYCLES
from hce_tb_regs import HceRegs

WR_LIMIT = 8
PRESCALE = 4
LATE_CYCLES = 3000
WR_ID_BASE = 0x20


class HceRasTimeoutTest(HceRasTestBase):
    """Late and missing write responses: status, detail, log, quarantine, block usable."""

    max_cycles = 26_000

    async def _quar(self):
        return (await self.rd("TIMEOUT_STATUS") >> 8) & 0x1F

    async def _output_late(self, q):
        env = self.env
        await self.clear_all()
        records = []
        env.driver.record_listeners.append(lambda qq, rec, cyc: records.append((qq, rec)))
        desc = self.quiet_job(qm.MODE_SHA256, 100)
        # The burst of the output's first byte only: a second held burst would leave Secure-boot
        # (two write slots) with no slot outside quarantine, which the specification allows to
        # stall until the late responses.
        env.wr.hold_responses(desc.dst_addr, 1, LATE_CYCLES)
        exp = (await self.submit(q, [desc]))[0]
        exp.status = qm.ST_WR_TIMEOUT
        exp.out_bytes = 0
        exp.output = b""
        exp.irq = True
        await self.traffic_all()
        while exp.sq_index in env.model.queues[q].outstanding:
            await ClockCycles(env.clk, 50)
        quar = await self._quar()
        self.expect_eq("WR_QUAR while the late response is out", quar, 1)
        await env.driver.wait_all()
        await ClockCycles(env.clk, LATE_CYCLES)
        env.wr.clear_holds()
        self.expect_eq("WR_QUAR after the late response", await self._quar(), 0)
        mine = [r for qq, r in records if qq == q and r.sq_index == exp.sq_index]
        if len(mine) == 1:
            rec = mine[0]
            addr = rec.detail & 0xFFFF
            want = rm.ErrWord(rm.RAS_SRC_AXI_WR, rm.RAS_CLASS_TIMEOUT, 0, q, True, addr)
            self.expect_eq(f"detail of {rec.describe()}", rec.detail, want.pack())
            if not WR_ID_BASE <= addr < WR_ID_BASE + env.cfg.wr_outstanding:
                self.error(f"detail AXI ID 0x{addr:x} is not a write slot's")
        log = await self.read_log()
        got = [(r.err.src, r.err.cls) for r, _ in log]
        if got != [(rm.RAS_SRC_AXI_WR, rm.RAS_CLASS_TIMEOUT)]:
            self.error(f"log {[r.err.describe() for r, _ in log]}, expected one AXI_WR "
                       f"TIMEOUT record")
        self.expect_eq("AXI_CNT", await self.rd("AXI_CNT"), 1 << 16)
        cause = await self.rd("RAS_CAUSE")
        if not cause & rm.CAUSE["TIMEOUT"]:
            self.error(f"RAS_CAUSE 0x{cause:03x}: TIMEOUT not set")
        await self.traffic_all()
        await env.driver.wait_all()
        self.case_done("timeout_wr_late")

    async def _record_never(self, q):
        env = self.env
        model = env.model
        await self.clear_all()
        st = model.queues[q]
        written = st.cq_written
        env.wr.hold_responses(model.cq_slot_addr(q, written), qm.CPL_BYTES, None)
        exp = (await self.submit(q, [self.quiet_job(qm.MODE_SHA3_256, 50)]))[0]
        size = st.cq_size
        for _ in range(400):
            if await env.csr.qread(q, HceRegs.CQ_TAIL) == (written + 1) % size:
                break
            await ClockCycles(env.clk, 50)
        else:
            self.error(f"q={q} CQ_TAIL does not pass the record whose write timed out")
        model.record_lost(q, exp.sq_index, qm.ST_WR_TIMEOUT)
        env.driver.skip_record(q)
        self.record_lost()
        await ClockCycles(env.clk, LOG_SETTLE_CYCLES)
        log = await self.read_log()
        got = [(r.err.src, r.err.cls) for r, _ in log]
        if got != [(rm.RAS_SRC_AXI_CPL, rm.RAS_CLASS_TIMEOUT)]:
            self.error(f"log {[r.err.describe() for r, _ in log]}, expected one AXI_CPL "
                       f"TIMEOUT record")
        cause = await self.rd("RAS_CAUSE")
        want = rm.CAUSE["TIMEOUT"] | rm.CAUSE["CPL_FAIL"]
        if cause & want != want:
            self.error(f"RAS_CAUSE 0x{cause:03x}, expected bits 0x{want:03x}")
        self.expect_eq("WR_QUAR with a response that never comes", await self._quar(), 1)
        await self.restart_after_lost_record(q, qm.ST_CPL_TIMEOUT, "timeout_cpl_never")
        await self.traffic_all()
        await env.driver.wait_all()
        self.case_done("timeout_cpl_never")

    async def body(self):
        env = self.env
        await self.start()
        await self.wr("TIMEOUT_CTRL", WR_LIMIT << 8 | PRESCALE << 16)
        await self._output_late(0)
        await self._record_never(env.cfg.num_queues - 1)
        await self.wr("TIMEOUT_CTRL", rm.reg_reset(next(f for n, _, f in rm.RAS_REGS
                                                        if n == "TIMEOUT_CTRL")))
        await env.driver.check_and_clear_irqs()
        self.report(f"{self.get_type_name()} ({env.cfg.name}): {env.cpl_sb.summary()}")
