"""The error log: overflow, sequence numbers, time stamps, pop, clear, LOG_CORR and the
corrected-count threshold.

Forty jobs whose source reads answer SLVERR (one bus error each, one AXI_RD event) run on
every queue with nobody popping the log. The RAS unit microarchitecture ("Error log"): the log
keeps the first 32 records (LEVEL 32, VALID), sets OVERFLOW and RAS_CAUSE.LOG_OVF and counts the
8 dropped events in OVF_COUNT; the records read in order with 32 consecutive sequence numbers and
non-decreasing time stamps, each between RAS_TIME read before the first job's doorbell and
after the last record (the stamp is RAS_TIME when the record is written); a pop while VALID is
0 is ignored; writing OVERFLOW clears it and OVF_COUNT; LOG_CLEAR empties the log and the
sequence number runs on (the next record's is 40 above the first one's: the dropped events
count too). Then LOG_CORR = 1 with CORR_THRESH = 2: two corrected read-buffer words
(injected) are logged as CORR records and the second sets RAS_CAUSE.CORR_THRESH. CNT_CLEAR
clears the counters.
"""

from cocotb.triggers import ClockCycles

import hce_queue_model as qm
import hce_ras_model as rm
from hce_ras_test_base import (CTRL_CNT_CLEAR, CTRL_LOG_CLEAR, CTRL_LOG_CORR, LOG_OVERFLOW,
                               LOG_SETTLE_CYCLES, LOG_VALID, HceRasTestBase)
from hce_tb_memory import AXI_SLVERR
from hce_tb_regs import HceRegs

JOBS = 40


class HceRasLogTest(HceRasTestBase):
    """Error log FIFO behaviour from the register view."""

    max_cycles = 20_000

    async def _overflow(self):
        env = self.env
        cfg = env.cfg
        await self.clear_all()
        per_q = {q: [] for q in range(cfg.num_queues)}
        for n in range(JOBS):
            desc = self.quiet_job(qm.MODE_SHA256, env.rng.randint(1, 200))
            env.mem.add_fault(desc.src_addr + env.rng.randrange(desc.src_len), 1, AXI_SLVERR,
                              False)
            per_q[n % cfg.num_queues].append(desc)
        time_before = await self.rd("RAS_TIME")
        for q, descs in per_q.items():
            await self.submit(q, descs)
        await env.driver.wait_all()
        env.mem.clear_faults()
        await ClockCycles(env.clk, LOG_SETTLE_CYCLES)
        time_after = await self.rd("RAS_TIME")
        status = await self.rd("ERRLOG_STATUS")
        want = rm.RAS_LOG_DEPTH | LOG_VALID | LOG_OVERFLOW | (JOBS - rm.RAS_LOG_DEPTH) << 16
        self.expect_eq("ERRLOG_STATUS after 40 events", status, want)
        cause = await self.rd("RAS_CAUSE")
        if not cause & rm.CAUSE["LOG_OVF"]:
            self.error(f"RAS_CAUSE 0x{cause:03x}: LOG_OVF not set")
        await self.wr("ERRLOG_STATUS", LOG_OVERFLOW)
        status = await self.rd("ERRLOG_STATUS")
        self.expect_eq("ERRLOG_STATUS after clearing OVERFLOW", status,
                       rm.RAS_LOG_DEPTH | LOG_VALID)
        log = await self.read_log()
        seqs = [r.seq for r, _ in log]
        base = seqs[0] if seqs else 0
        self.seq_base = base
        if seqs != [(base + n) & rm.RAS_SEQ_MASK for n in range(rm.RAS_LOG_DEPTH)]:
            self.error(f"sequence numbers {seqs}, expected 32 consecutive ones")
        stamps = [r.time_stamp for r, _ in log]
        if stamps != sorted(stamps):
            self.error(f"time stamps not in order: {stamps}")
        # The test runs well inside RAS_TIME's 32-bit wrap.
        if stamps and not time_before <= stamps[0] <= stamps[-1] <= time_after:
            self.error(f"time stamps {stamps[0]} to {stamps[-1]}, expected RAS_TIME values "
                       f"from {time_before} to {time_after}")
        for rec, uncorr in log:
            if (rec.err.src, rec.err.cls) != (rm.RAS_SRC_AXI_RD, rm.RAS_CLASS_SLVERR) or uncorr:
                self.error(f"log record {rec.err.describe()}, expected AXI_RD SLVERR")
        await self.wr("ERRLOG_POP", 1)
        self.expect_eq("ERRLOG_STATUS after a pop of the empty log",
                       await self.rd("ERRLOG_STATUS"), 0)
        self.expect_eq("ERRLOG_HEAD0 of the empty log", await self.rd("ERRLOG_HEAD0"), 0)
        self.case_done("log_overflow")

    async def _corr_logging(self):
        env = self.env
        await self.clear_all()
        await self.wr("RAS_CTRL", CTRL_LOG_CORR)
        await self.wr("CORR_THRESH", 2)
        for n in range(2):
            reg = await self.arm_ram(rm.RAS_SRC_RDBUF, [env.rng.randrange(64)], False)
            await self.submit(n % env.cfg.num_queues, [self.quiet_job()])
            if not await self.wait_done(reg):
                self.error(f"{reg} DONE never set")
            await env.driver.wait_all()
            cause = await self.rd("RAS_CAUSE")
            if bool(cause & rm.CAUSE["CORR_THRESH"]) != (n == 1):
                self.error(f"RAS_CAUSE 0x{cause:03x} after {n + 1} corrected words with "
                           f"CORR_THRESH 2")
        await ClockCycles(env.clk, LOG_SETTLE_CYCLES)
        log = await self.read_log()
        got = [(r.err.src, r.err.cls, r.seq) for r, _ in log]
        # The sequence number runs on across the clear: 40 events since the first record read.
        want = [(rm.RAS_SRC_RDBUF, rm.RAS_CLASS_CORR, (self.seq_base + JOBS + n) & rm.RAS_SEQ_MASK)
                for n in range(2)]
        if got != want:
            self.error(f"log with LOG_CORR = 1: {got}, expected {want}")
        self.expect_eq("CNT_RDBUF", await self.rd("CNT_RDBUF"), 2)
        await self.wr("RAS_CTRL", CTRL_CNT_CLEAR)
        self.expect_eq("CNT_RDBUF after CNT_CLEAR", await self.rd("CNT_RDBUF"), 0)
        self.expect_eq("RAS_CTRL (pulses read 0)", await self.rd("RAS_CTRL"), 0)
        await self.wr("CORR_THRESH", 0)
        await self.wr("RAS_CTRL", CTRL_LOG_CLEAR)
        # CORR_THRESH is enabled in RAS_CAUSE_EN: it set IRQ_STATUS.ERR with no error record.
        irq = await env.csr.read(HceRegs.IRQ_STATUS)
        if not irq & HceRegs.IRQ_ERR:
            self.error(f"IRQ_STATUS 0x{irq:03x}: ERR not set by RAS_CAUSE.CORR_THRESH")
        await env.csr.write(HceRegs.IRQ_STATUS, HceRegs.IRQ_ERR)
        self.case_done("log_corr_thresh")

    async def body(self):
        env = self.env
        await self.start(5)
        await self._overflow()
        await self._corr_logging()
        await env.driver.check_and_clear_irqs()
        self.report(f"{self.get_type_name()} ({env.cfg.name}): {env.cpl_sb.summary()}")
