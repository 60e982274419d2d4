"""SECDED RAM injection at the top level: every aclk RAM (descriptor prefetch buffer, read
buffer, write buffer, error log) with one and with two bits, on the next write and on the next
read, under traffic on every queue, with the halt and the continue policy.

Each case is the reference model's (hce_ras_model.injection_plan) and its acceptance the
model's expect() (RAS unit microarchitecture, "Acceptance per injection"). The injector is armed
with the engine idle, so that the next access of the chosen kind is the target job's: its
descriptor landing or dispatch read (prefetch buffer), its descriptor fetch beat (read buffer),
its first output beat (write buffer; the output is written before the job's record), or the
log record of its bus error (error log). Traffic on every queue starts once DONE is set. Then:

* one bit: every job ends ST_OK with the right output; CNT_<RAM>.CORR counts one; no log
  record (LOG_CORR = 0); for the error log, the record reads corrected and CNT_ERRLOG.CORR
  counts one;
* two bits: the target job alone ends with the RAM's ST_ECC_* status, its detail is the error
  word (source, class, queue, job_valid; a descriptor error has tag and opcode 0), UNCORR counts
  one, one log record names the RAM (and, for the prefetch buffer and the read buffer, the
  job; for the prefetch buffer also its buffer word), RAS_CAUSE.UNCORR and IRQ_STATUS.ERR are
  set; for the error log, HEAD_UNCORR, CNT_ERRLOG.UNCORR and RAS_CAUSE.LOG_ECC, and no job is
  affected;
* for the error log with one bit, the corrected record is the bus error's as the RAS model
  logs it: AXI_RD SLVERR naming the job (queue, sq_index) and the AXI ID of the burst that the
  memory answered with SLVERR (RAS unit microarchitecture, "Job identity");
* with HALT_ON_ERR the target queue halts after the failing job, completes nothing more until
  RESTART and then the held descriptors.
"""

import cocotb
from cocotb.triggers import ClockCycles

import hce_queue_model as qm
import hce_ras_model as rm
from hce_ras_test_base import HceRasTestBase, LOG_SETTLE_CYCLES
from hce_tb_memory import AXI_SLVERR
from hce_tb_regs import HceRegs

BUILT_RAMS = (rm.RAS_SRC_PREFETCH, rm.RAS_SRC_RDBUF, rm.RAS_SRC_WRBUF, rm.RAS_SRC_ERRLOG)


class HceRasInjectTest(HceRasTestBase):
    """One and two bits in each aclk SECDED RAM, write and read, both policies."""

    max_cycles = 160_000

    async def _set_halt(self, q, halt):
        env = self.env
        env.model.queues[q].halt_on_err = halt
        await env.csr.qwrite(q, HceRegs.QCTRL, HceRegs.qctrl_value(True, halt))

    def _positions(self, case):
        rng = self.env.rng
        width = min(self.code_width(case.src), rm.ram_table(self.env.cfg)[case.src].code_w)
        first = rng.randrange(width)
        if case.flips == 1:
            return [first]
        return [first, rng.choice([b for b in range(width) if b != first])]

    async def _traffic(self, skip_q):
        env = self.env
        jobs = {q: [env.gen.random_hash_job(qm.HASH_MODES, max_len=1200) for _ in range(3)]
                for q in range(env.cfg.num_queues) if q != skip_q}
        for q, descs in jobs.items():
            await self.submit(q, descs)

    async def _held_until_restart(self, q):
        """The halted queue takes no descriptor until RESTART, then completes them."""
        env = self.env
        drv = env.driver
        model = env.model
        head = await env.csr.qread(q, HceRegs.SQ_HEAD)
        if head != model.queues[q].sq_tail:
            self.error(f"q={q} SQ_HEAD {head} at the halt, expected {model.queues[q].sq_tail}")
        late = [self.quiet_job(qm.MODE_SHA256) for _ in range(2)]
        for desc in late:
            drv.write_descriptor(q, desc)
        HceRasTestBase.submitted += len(late)
        held = model.halt_at(q, head)
        await drv.doorbell(q)
        await ClockCycles(env.clk, 2000)
        if await env.csr.qread(q, HceRegs.SQ_HEAD) != head:
            self.error(f"q={q} SQ_HEAD moved while halted")
        await env.csr.qwrite(q, HceRegs.QCTRL, HceRegs.qctrl_value(True, True) |
                             HceRegs.QCTRL_RESTART)
        model.restart(q, held)

    async def _wait_halted(self, q):
        env = self.env
        for _ in range(400):
            qstatus = await env.csr.qread(q, HceRegs.QSTATUS)
            if qstatus & HceRegs.QSTATUS_HALTED and not qstatus & HceRegs.QSTATUS_BUSY:
                return True
            await ClockCycles(env.clk, 50)
        return False

    def _target(self, case, q):
        desc = self.quiet_job(qm.MODE_SHA256 if case.src == rm.RAS_SRC_WRBUF else
                              self.env.rng.choice((qm.MODE_SHA256, qm.MODE_SHA3_256)))
        if case.src == rm.RAS_SRC_ERRLOG:
            # A bus error on the source read: the log record that the injection hits.
            desc.src_len = max(desc.src_len, 16)
            self.env.mem.add_fault(desc.src_addr + self.env.rng.randrange(desc.src_len), 1,
                                   AXI_SLVERR, False)
        return desc

    async def _run_case(self, case, q, halt):
        env = self.env
        name = case.name()
        exp_case = rm.expect(case, env.cfg, halt)
        await self._set_halt(q, halt)
        await self.clear_all()
        before = await self.counters()
        records = []
        env.driver.record_listeners.append(lambda qq, rec, cyc: records.append((qq, rec)))
        env.rd.error_beats.clear()
        reg = await self.arm_ram(case.src, self._positions(case), case.on_read)
        exp = (await self.submit(q, [self._target(case, q)]))[0]
        if exp_case.failed_jobs:
            exp.alt_status = (exp_case.status,)
            if case.src in (rm.RAS_SRC_PREFETCH, rm.RAS_SRC_RDBUF):
                exp.tag = None
                exp.opcode = None
        if not await self.wait_done(reg):
            self.error(f"{name}: {reg} DONE never set")
            await self.disarm(reg)
        traffic = cocotb.start_soon(self._traffic(q if halt else None))
        await traffic
        if halt and exp_case.failed_jobs:
            while exp.sq_index in env.model.queues[q].outstanding:
                await ClockCycles(env.clk, 50)
            if not await self._wait_halted(q):
                self.error(f"{name}: q={q} not halted after its failing job")
            else:
                await self._held_until_restart(q)
        await env.driver.wait_all()
        env.mem.clear_faults()
        await ClockCycles(env.clk, LOG_SETTLE_CYCLES)
        await self._check_case(case, exp_case, q, exp, records, before)
        await self._set_halt(q, False)
        self.case_done(name)

    async def _check_case(self, case, exp_case, q, exp, records, before):
        name = case.name()
        after = await self.counters()
        cnt = "CNT_" + rm.SRC_NAMES[case.src]
        d_corr = (after[cnt] & 0xFFFF) - (before[cnt] & 0xFFFF)
        d_uncorr = (after[cnt] >> 16) - (before[cnt] >> 16)
        want_corr = 1 if case.flips == 1 else 0
        if d_corr != want_corr or d_uncorr != exp_case.uncorr:
            self.error(f"{name}: {cnt} counted {d_corr} corrected and {d_uncorr} "
                       f"uncorrectable, expected {want_corr} and {exp_case.uncorr}")
        failed = [(qq, r) for qq, r in records if r.status != qm.ST_OK]
        want_fail = []
        if case.src == rm.RAS_SRC_ERRLOG:
            want_fail = [(q, exp.sq_index, qm.ST_RD_SLVERR)]
        elif exp_case.failed_jobs:
            want_fail = [(q, exp.sq_index, exp_case.status)]
        got_fail = [(qq, r.sq_index, r.status) for qq, r in failed]
        if got_fail != want_fail:
            self.error(f"{name}: failed records {got_fail}, expected {want_fail}")
        log = await self.read_log()
        cause = await self.rd("RAS_CAUSE")
        if case.src == rm.RAS_SRC_ERRLOG:
            self._check_log_case(case, log, q, exp, cause)
            return
        if exp_case.failed_jobs and failed:
            rec = failed[0][1]
            # The address the specification gives (RAS unit microarchitecture, "Error word
            # and record", "Job identity"): 0 for a descriptor error (a prefetch buffer word,
            # a beat of the descriptor fetch); for the write buffer beat 0 (the injection
            # hits the first beat written) of source 1 + core, the core being any of the
            # configuration's (one in Secure-boot).
            addrs = [0]
            if case.src == rm.RAS_SRC_WRBUF:
                addrs = [(1 + core) << 8 for core in range(self.env.cfg.num_cores)]
            wants = [rm.ErrWord(case.src, rm.RAS_CLASS_UNCORR, 0, q, True, a).pack()
                     for a in addrs]
            if rec.detail not in wants:
                self.error(f"{name}: detail of the failing record 0x{rec.detail:08x}, "
                           f"expected one of {[hex(w) for w in wants]}")
            # The first read-buffer beat after arming is the target's descriptor fetch: a
            # descriptor with an unusable beat, like one with an unusable prefetch word, is
            # never used, so its record has tag and opcode 0.
            if case.src in (rm.RAS_SRC_PREFETCH, rm.RAS_SRC_RDBUF) and (rec.tag or rec.opcode):
                self.error(f"{name}: {rec.describe()}: tag and opcode must be 0")
        want_log = exp_case.log_records
        if len(log) != want_log:
            self.error(f"{name}: {len(log)} log records, expected {want_log}: "
                       f"{[r.err.describe() for r, _ in log]}")
        for rec, uncorr in log:
            err = rec.err
            if (err.src, err.cls) != (case.src, rm.RAS_CLASS_UNCORR) or uncorr:
                self.error(f"{name}: log record {err.describe()}, expected "
                           f"{rm.SRC_NAMES[case.src]} UNCORR")
            if case.src == rm.RAS_SRC_RDBUF and (not err.job_valid or err.queue != q or
                                                 rec.sq_index != exp.sq_index):
                self.error(f"{name}: log record {err.describe()} sq_index {rec.sq_index}: "
                           f"expected queue {q}, sq_index {exp.sq_index}")
            if case.src == rm.RAS_SRC_PREFETCH:
                if not err.job_valid or err.queue != q or rec.sq_index != exp.sq_index or \
                        (err.addr & 0xFFF) >> 2 != q:
                    self.error(f"{name}: log record {err.describe()} sq_index {rec.sq_index}: "
                               f"expected queue {q}, sq_index {exp.sq_index}, word of queue {q}")
        if exp_case.cause and not cause & exp_case.cause:
            self.error(f"{name}: RAS_CAUSE 0x{cause:03x}, expected bit 0x{exp_case.cause:x}")
        if not exp_case.cause and cause:
            self.error(f"{name}: RAS_CAUSE 0x{cause:03x} after a corrected error, expected 0")
        irq = await self.env.csr.read(HceRegs.IRQ_STATUS)
        if exp_case.failed_jobs and not irq & HceRegs.IRQ_ERR:
            self.error(f"{name}: IRQ_STATUS 0x{irq:03x}: ERR not set")

    def _check_log_case(self, case, log, q, exp, cause):
        name = case.name()
        if len(log) != 1:
            self.error(f"{name}: {len(log)} log records, expected 1 (the bus error's)")
            return
        rec, uncorr = log[0]
        if case.flips == 2:
            if not uncorr:
                self.error(f"{name}: HEAD_UNCORR 0 for a record with two flipped bits")
            if not cause & rm.CAUSE["LOG_ECC"]:
                self.error(f"{name}: RAS_CAUSE 0x{cause:03x}: LOG_ECC not set")
            return
        # The bus error's record, as the RAS model logs it: AXI_RD naming the job (RAS unit
        # microarchitecture, "Job identity") and the AXI ID of the burst whose beat the memory
        # answered with SLVERR.
        rd_ids = sorted({rid for rid, _, _ in self.env.rd.error_beats})
        if len(rd_ids) != 1:
            self.error(f"{name}: read error beats of AXI IDs {rd_ids}, expected one burst's")
        ras = rm.HceRasModel(self.env.cfg)
        ras.axi_error(rm.RAS_SRC_AXI_RD, rm.RAS_CLASS_SLVERR, (q, exp.sq_index),
                      axi_id=rd_ids[0] if rd_ids else 0)
        ras.drain_log()
        want, _ = ras.log.records[0]
        if uncorr or (rec.err, rec.sq_index) != (want.err, want.sq_index):
            self.error(f"{name}: corrected record {rec.err.describe()} sq_index "
                       f"{rec.sq_index} (HEAD_UNCORR {int(uncorr)}), expected "
                       f"{want.err.describe()} sq_index {want.sq_index}")

    async def body(self):
        env = self.env
        cfg = env.cfg
        await self.start()
        cases = [c for c in rm.injection_plan(cfg) if c.src in BUILT_RAMS]
        for n, case in enumerate(cases):
            q = n % cfg.num_queues
            halt = case.flips == 2 and (n // 2) % 2 == 0
            await self._run_case(case, q, halt)
        await env.driver.check_and_clear_irqs()
        self.report(f"{self.get_type_name()} ({cfg.name}): {len(cases)} cases "
                    f"({', '.join(c.name() for c in cases)}); {env.cpl_sb.summary()}")
