"""Every AXI error phase, response time-outs and the error log overflowing.

Programming model ("Error statuses", "Error word", "Failed completion record", "Response
time-outs") and the RAS unit microarchitecture ("Error log", "Counters", "Response
time-outs").
1. Bus errors under traffic on every queue, each queue halting or going on: SLVERR and DECERR
   on a descriptor read, a data read and a data write of one random job; that job ends with
   its ST_DESC_*, ST_RD_* or ST_WR_* status, out_bytes 0, detail naming AXI_DESC, AXI_RD or
   AXI_WR with class SLVERR or DECERR and its queue, and one error log record with that word
   and its sq_index; every other job ends ST_OK; AXI_CNT counts. The failing read burst's AXI
   ID is the RID of the beats that the memory answered with the error: the log record has it,
   and so has the detail of a data read, while a descriptor read's detail has address 0 (RAS
   unit microarchitecture, "Job identity"), whichever ID the fetch took; in the descriptor
   read's DECERR case another job's source read is held in flight while the victim's fetch is
   issued, so that the fetch takes another ID than on an idle bus.
2. Completion-record write SLVERR and DECERR: the job's record is lost, CQ_TAIL advances past
   its slot, the queue halts whatever HALT_ON_ERR says with LAST_ERR ST_CPL_SLVERR or
   ST_CPL_DECERR, QERR.CPL_FAIL and CPL_FAIL_IDX name the slot and the sq_index, an error log
   record names source AXI_CPL, the slot and the sq_index; RESTART clears QERR and the queue
   goes on; the other queues never stop.
3. Time-outs (TIMEOUT_CTRL: a tick per cycle, limits of 64 ticks): a descriptor fetch, a data
   read and a data write whose response is held 400 cycles (the memory holds the bursts that
   read the job's descriptor slot or its source, or write its output) end ST_DESC_TIMEOUT,
   ST_RD_TIMEOUT and ST_WR_TIMEOUT with class TIMEOUT, the read cases with the held burst's
   AXI ID in the log record (and in the detail of the data read); the late response is
   dropped, the quarantine counts return to 0, AXI_CNT counts the time-outs, and traffic on
   every queue then runs clean.
4. The log overflowing: 40 jobs with a data read error and nobody popping the log; LEVEL reads
   32, OVERFLOW 1 and 32 + OVF_COUNT the events; the seq fields count up; LOG_CLEAR empties
   it.
Reports ras_jobs_lost.
"""

import cocotb
from cocotb.triggers import ClockCycles

import hce_queue_model as qm
from hce_tb_memory import AXI_DECERR, AXI_SLVERR
from hce_tb_regs import HceRegs
import tc_indep_ras_base as rb
from tc_indep_ras_base import HceIndepRasBase

TIMEOUT_HOLD_CYCLES = 400   # a held response's delay: past the 64-tick limits
BUSY_HOLD_CYCLES = 1000     # a held source read that keeps its AXI ID in flight
_PHASE = {"desc": ("AXI_DESC", qm.ST_DESC_SLVERR, qm.ST_DESC_DECERR),
          "rd": ("AXI_RD", qm.ST_RD_SLVERR, qm.ST_RD_DECERR),
          "wr": ("AXI_WR", qm.ST_WR_SLVERR, qm.ST_WR_DECERR)}


class HceIndepRasAxiTest(HceIndepRasBase):
    """Bus errors of every phase, time-outs, log overflow."""

    max_cycles = 540_000

    async def body(self):
        env = self.env
        cfg = env.cfg
        self.start()
        await self.setup_queues(sq_log2=5, cq_log2=5)
        i = 0
        for phase in _PHASE:
            for resp in (AXI_SLVERR, AXI_DECERR):
                await self._bus_error(phase, resp, halt=i % 2 == 0)
                self.case_done(f"{phase} response {resp}")
                i += 1
        for resp in (AXI_SLVERR, AXI_DECERR):
            await self._record_error(resp)
            self.case_done(f"record write response {resp}")
        await self._timeouts()
        self.case_done("time-outs")
        await self._overflow()
        self.case_done("log overflow")
        lost = self.submitted - self.records_seen - self.records_lost
        self.report(f"PERF ras_jobs_lost {lost}")
        if lost:
            self.error(f"{lost} descriptors with neither a record nor a failure report")
        await env.driver.check_and_clear_irqs()
        self.report(f"{self.get_type_name()} ({cfg.name}): {env.cpl_sb.summary()}")

    def _job(self, q=None):
        rng = self.env.rng
        return self.env.gen.hash_job(rng.choice((qm.MODE_SHA256, qm.MODE_SHA3_256,
                                                 qm.MODE_SHA512)), rng.randint(100, 800))

    async def _bus_error(self, phase, resp, halt):
        env = self.env
        rng = env.rng
        model = env.model
        what = f"{phase} {'DECERR' if resp == AXI_DECERR else 'SLVERR'}"
        await self.set_policy(halt)
        _, cnt0 = await self.raw_read(rb.AXI_CNT)
        vq = rng.randrange(env.cfg.num_queues)
        victim = self._job()
        busy_id = None
        if phase == "desc" and resp == AXI_DECERR:
            busy_id = await self._busy_read_id(vq)
        if phase == "desc":
            env.mem.add_fault(model.sq_slot_addr(vq, model.queues[vq].sq_tail), qm.DESC_BYTES,
                              resp, False)
        elif phase == "rd":
            env.mem.add_fault(victim.src_addr + rng.randrange(victim.src_len), 1, resp, False)
        else:
            env.mem.add_fault(victim.dst_addr, 1, resp, True)
        env.rd.error_beats.clear()
        exps = await env.driver.submit(vq, [victim])
        self.submitted += 1
        self.case_jobs[(vq, exps[0].sq_index)] = victim
        await self.submit_case(2, self._job, alt_status=())
        fails = await self.finish_case(halt)
        env.mem.clear_faults()
        env.rd.clear_holds()
        log = await self.read_log()
        src, st_slv, st_dec = _PHASE[phase]
        status = st_dec if resp == AXI_DECERR else st_slv
        cls = rb.CLS_DECERR if resp == AXI_DECERR else rb.CLS_SLVERR
        words = None
        if phase != "wr":
            ids = sorted({rid for rid, _, _ in env.rd.error_beats})
            if len(ids) != 1:
                self.error(f"{what}: read error beats of AXI IDs {ids}, expected one burst's")
            busy = "" if busy_id is None else f" (AXI ID {busy_id} held in flight)"
            self.report(f"{what}: the failing read burst had AXI ID {ids}{busy}")
            words = self._read_words(phase, rb.SRC[src], cls, vq, exps[0].sq_index, ids)
        self.check_failure(what, fails, (status,), rb.SRC[src], cls, log=log, words=words)
        _, cnt1 = await self.raw_read(rb.AXI_CNT)
        if (cnt1 & 0xFFFF) <= (cnt0 & 0xFFFF):
            self.error(f"{what}: AXI_CNT did not count ({cnt0:08x} -> {cnt1:08x})")

    async def _record_error(self, resp):
        env = self.env
        rng = env.rng
        model = env.model
        drv = env.driver
        what = f"record write {'DECERR' if resp == AXI_DECERR else 'SLVERR'}"
        await self.set_policy(False)
        vq = rng.randrange(env.cfg.num_queues)
        st = model.queues[vq]
        slot = st.cq_written % st.cq_size
        env.mem.add_fault(model.cq_slot_addr(vq, st.cq_written), qm.CPL_BYTES, resp, True)
        exp = (await drv.submit(vq, [self._job()]))[0]
        self.submitted += 1
        for _ in range(500):
            tail = await env.csr.qread(vq, HceRegs.CQ_TAIL)
            if tail == (slot + 1) % st.cq_size:
                break
            await ClockCycles(env.clk, 40)
        else:
            self.error(f"{what}: CQ_TAIL {tail} did not pass slot {slot}")
        status = qm.ST_CPL_DECERR if resp == AXI_DECERR else qm.ST_CPL_SLVERR
        model.record_lost(vq, exp.sq_index, status)
        drv.skip_record(vq)
        self.records_lost += 1
        env.mem.clear_faults()
        await ClockCycles(env.clk, 50)
        qs = await env.csr.qread(vq, HceRegs.QSTATUS)
        qerr = await env.csr.qread(vq, rb.QERR)
        idx = await env.csr.qread(vq, rb.CPL_FAIL_IDX)
        if not qs & HceRegs.QSTATUS_HALTED or (qs >> HceRegs.QSTATUS_ERR_LSB) & 0xFF != status:
            self.error(f"{what}: QSTATUS 0x{qs:08x}: expected HALTED and LAST_ERR 0x{status:02x}")
        if not qerr & 1 or (qerr >> 8) & 0xFF != 1 or idx != (exp.sq_index << 16) | slot:
            self.error(f"{what}: QERR 0x{qerr:x} CPL_FAIL_IDX 0x{idx:08x}; expected CPL_FAIL, "
                       f"count 1, slot {slot}, sq_index {exp.sq_index}")
        log = await self.read_log()
        cls = rb.CLS_DECERR if resp == AXI_DECERR else rb.CLS_SLVERR
        want = [w for w in log if rb.word_fields(w[0])["src"] == rb.SRC["AXI_CPL"]
                and rb.word_fields(w[0])["cls"] == cls and w[0] & 0xFFFF == slot
                and w[1] & 0xFFFF == exp.sq_index]
        if len(want) != 1:
            self.error(f"{what}: error log {[(hex(a), hex(b)) for a, b in log]} has no one "
                       f"AXI_CPL record for slot {slot} sq_index {exp.sq_index}")
        # The halted queue holds later work until RESTART; the others go on.
        held_descs = [self._job() for _ in range(2)]
        for desc in held_descs:
            drv.write_descriptor(vq, desc)
        self.submitted += 2
        await drv.doorbell(vq)
        await self.submit_case(2, self._job, alt_status=())
        for q in range(env.cfg.num_queues):
            if q == vq:
                continue
            for _ in range(400):
                if not model.queues[q].outstanding:
                    break
                await ClockCycles(env.clk, 100)
        # The queue stopped at the lost record: the two descriptors written after it wait,
        # and SQ_HEAD names the first of them.
        halt_index = (exp.sq_index + 1) % st.sq_size
        head = await env.csr.qread(vq, HceRegs.SQ_HEAD)
        if head != halt_index:
            self.error(f"{what}: SQ_HEAD {head} on the stopped queue, expected {halt_index} "
                       f"(the descriptor after the lost record's)")
        held = model.halt_at(vq, halt_index)
        await env.csr.qwrite(vq, HceRegs.QCTRL, HceRegs.qctrl_value(True, False)
                             | HceRegs.QCTRL_RESTART)
        model.restart(vq, held)
        model.queues[vq].halted = False
        await drv.wait_all()
        self.case_jobs = {}
        self.fails = []
        qerr = await env.csr.qread(vq, rb.QERR)
        if qerr & 1 or (qerr >> 8) & 0xFF:
            self.error(f"{what}: QERR 0x{qerr:x} after RESTART")

    async def _busy_read_id(self, vq):
        """One job on another queue whose source read the memory holds BUSY_HOLD_CYCLES:
        returns its AXI ID once its AR is taken. That ID stays in flight while the victim's
        descriptor fetch is issued, so the fetch takes another ID than the one an idle bus
        gives it, and the descriptor case's detail address 0 is not the fetch's ID."""
        env = self.env
        q = (vq + 1) % env.cfg.num_queues
        desc = env.gen.hash_job(qm.MODE_SHA256, 40, src_offset=0, src_align=256)
        env.rd.held_ids.clear()
        env.rd.hold_responses(desc.src_addr, desc.src_len, BUSY_HOLD_CYCLES)
        exps = await env.driver.submit(q, [desc])
        self.submitted += 1
        self.case_jobs[(q, exps[0].sq_index)] = desc
        for _ in range(BUSY_HOLD_CYCLES // 10):
            if env.rd.held_ids:
                return env.rd.held_ids[0][0]
            await ClockCycles(env.clk, 10)
        self.error(f"q={q}: no read of the held source within {BUSY_HOLD_CYCLES} cycles")
        return None

    @staticmethod
    def _read_words(phase, src, cls, q, sq_index, ids):
        """{(queue, sq_index): (detail, log word 0)} of a read error of the job: the log has
        the failing burst's AXI ID, the detail too but for a descriptor read (address 0)."""
        axi_id = ids[0] if ids else 0
        log_word = rb.error_word(src, cls, q, axi_id)
        detail = rb.error_word(src, cls, q, 0) if phase == "desc" else log_word
        return {(q, sq_index): (detail, log_word)}

    async def _timeouts(self):
        env = self.env
        model = env.model
        await self.set_policy(False)
        await self.raw_write(rb.TIMEOUT_CTRL, 64 | (64 << 8) | (0 << 16))
        _, cnt0 = await self.raw_read(rb.AXI_CNT)
        for phase, status in (("desc", qm.ST_DESC_TIMEOUT), ("rd", qm.ST_RD_TIMEOUT),
                              ("wr", qm.ST_WR_TIMEOUT)):
            q = env.rng.randrange(env.cfg.num_queues)
            # A burst never crosses a 16-beat boundary (read DMA microarchitecture): a message
            # of 40 bytes at a 256-byte boundary is one burst in both configurations.
            desc = env.gen.hash_job(qm.MODE_SHA256, 40, src_offset=0, src_align=256)
            # The memory holds, by address, the one burst of the phase: the fetch of the job's
            # descriptor slot, the read of its source or the write of its output.
            env.rd.held_ids.clear()
            if phase == "desc":
                env.rd.hold_responses(model.sq_slot_addr(q, model.queues[q].sq_tail),
                                      qm.DESC_BYTES, TIMEOUT_HOLD_CYCLES)
            elif phase == "rd":
                env.rd.hold_responses(desc.src_addr, desc.src_len, TIMEOUT_HOLD_CYCLES)
            else:
                env.wr.hold_responses(desc.dst_addr, 1, TIMEOUT_HOLD_CYCLES)
            exps = await env.driver.submit(q, [desc])
            self.submitted += 1
            exps[0].alt_status = (status,)
            self.case_jobs[(q, exps[0].sq_index)] = desc
            fails = await self.finish_case(False)
            await ClockCycles(env.clk, TIMEOUT_HOLD_CYCLES + 200)
            env.rd.clear_holds()
            env.wr.clear_holds()
            log = await self.read_log()
            src = {"desc": "AXI_DESC", "rd": "AXI_RD", "wr": "AXI_WR"}[phase]
            words = None
            if phase != "wr":
                ids = [arid for arid, _ in env.rd.held_ids]
                if len(ids) != 1:
                    self.error(f"time-out {src}: held read bursts of AXI IDs {ids}, expected "
                               f"one")
                words = self._read_words(phase, rb.SRC[src], rb.CLS_TIMEOUT, q,
                                         exps[0].sq_index, ids)
            self.check_failure(f"time-out {src}", fails, (status,), rb.SRC[src],
                               rb.CLS_TIMEOUT, log=log, words=words)
            _, tst = await self.raw_read(rb.TIMEOUT_CTRL + 4)
            if tst & 0x1F1F:
                self.error(f"time-out {src}: TIMEOUT_STATUS 0x{tst:x} after the late response")
        _, cnt1 = await self.raw_read(rb.AXI_CNT)
        if (cnt1 >> 16) - (cnt0 >> 16) != 3:
            self.error(f"AXI_CNT time-outs {cnt0 >> 16} -> {cnt1 >> 16}, expected 3 more")
        await self.raw_write(rb.TIMEOUT_CTRL, 0xFF | (0xFF << 8) | (0xC << 16))
        await self.submit_case(2, self._job, alt_status=())
        fails = await self.finish_case(False)
        if fails:
            self.error(f"after the time-outs: {[(q, hex(r.status)) for q, r in fails]}")

    async def _overflow(self):
        env = self.env
        rng = env.rng
        await self.set_policy(False)
        await self.raw_write(rb.RAS_CTRL, 1 << 2)
        n = 40
        for k in range(n):
            q = k % env.cfg.num_queues
            desc = self._job()
            env.mem.add_fault(desc.src_addr + rng.randrange(desc.src_len), 1, AXI_SLVERR, False)
            exps = await env.driver.submit(q, [desc])
            self.submitted += 1
            self.case_jobs[(q, exps[0].sq_index)] = desc
        fails = await self.finish_case(False)
        env.mem.clear_faults()
        if len(fails) != n:
            self.error(f"log overflow: {len(fails)} read errors, expected {n}")
        await ClockCycles(env.clk, 100)
        _, st = await self.raw_read(rb.ERRLOG_STATUS)
        level, ovf = st & 0x3F, st >> 16
        if level != 32 or not st & rb.LOG_OVERFLOW or level + ovf != n:
            self.error(f"log overflow: ERRLOG_STATUS 0x{st:08x}: LEVEL {level}, OVF_COUNT "
                       f"{ovf}, expected 32 and {n - 32} with OVERFLOW")
        recs = await self.read_log()
        seqs = [w1 >> 16 for _, w1 in recs]
        if len(recs) != 32 or any((b - a) & 0xFFFF < 1 for a, b in zip(seqs, seqs[1:])):
            self.error(f"log overflow: {len(recs)} records popped, seq {seqs}")
        await self.raw_write(rb.RAS_CTRL, 1 << 2)
        await ClockCycles(env.clk, 10)
        _, st = await self.raw_read(rb.ERRLOG_STATUS)
        if st & (0x3F | rb.LOG_VALID | rb.LOG_OVERFLOW) or st >> 16:
            self.error(f"ERRLOG_STATUS 0x{st:08x} after LOG_CLEAR")
