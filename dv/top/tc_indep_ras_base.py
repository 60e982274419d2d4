"""Base of the independent RAS and isolation tests: traffic on every queue where any job may be
the one an error hits, the halt-or-continue policy and RESTART, the error log and counters.

Written from the RAS unit microarchitecture ("Error word and record", "Error log", "Counters",
"Injection", "Registers", "Acceptance per injection") and the programming model ("Errors,
isolation and recovery"). The tests do not know in advance which job an injected error hits:
every job of a case is submitted as one that may fail, and the records are then judged
against the case's acceptance (which statuses, how many, which error word). A queue that
halts is restarted from SQ_HEAD after the halt bound is checked: at most 2 x NumCores + 6
descriptors of the queue complete after the failing one.
"""

from cocotb.triggers import ClockCycles

import hce_queue_model as qm
from hce_tb_regs import HceRegs
from tc_indep_base import HceIndepBase

RAS_CTRL = 0x100
RAS_CAUSE = 0x104
ERRLOG_STATUS = 0x110
ERRLOG_POP = 0x114
ERRLOG_HEAD0 = 0x118
ERRLOG_HEAD1 = 0x11C
CNT = {"PREFETCH": 0x140, "RDBUF": 0x144, "WRBUF": 0x148, "CTX": 0x14C, "KEY": 0x150,
       "STACK": 0x154, "ERRLOG": 0x158}
PAR_CNT = 0x15C
AXI_CNT = 0x160
TIMEOUT_CTRL = 0x130
INJ = {"PREFETCH": 0x180, "RDBUF": 0x184, "WRBUF": 0x188, "CTX": 0x18C, "KEY": 0x190,
       "STACK": 0x194, "ERRLOG": 0x198}
INJ_PAR0 = 0x1A0
QERR = 0x2C
CPL_FAIL_IDX = 0x30
INJ_ARM = 1 << 0
INJ_ON_READ = 1 << 1
INJ_DOUBLE = 1 << 2
INJ_DONE = 1 << 3
LOG_VALID = 1 << 8
LOG_HEAD_UNCORR = 1 << 9
LOG_OVERFLOW = 1 << 10
SRC = {"PREFETCH": 1, "RDBUF": 2, "WRBUF": 3, "CTX": 4, "KEY": 5, "STACK": 6, "ERRLOG": 7,
       "BANK": 8, "CHAIN": 9, "BLKBUF": 10, "PRECOMP": 11, "CONST": 12, "CAPTURE": 13,
       "AXI_DESC": 16, "AXI_RD": 17, "AXI_WR": 18, "AXI_CPL": 19, "ERESET": 20}
CLS_CORR = 1
CLS_UNCORR = 2
CLS_PARITY = 3
CLS_SLVERR = 4
CLS_DECERR = 5
CLS_TIMEOUT = 6


_DESC_LOST = (qm.ST_DESC_SLVERR, qm.ST_DESC_DECERR, qm.ST_DESC_TIMEOUT, qm.ST_ECC_DESC,
              qm.ST_ECC_RDBUF)


def error_word(src, cls, queue, addr, core=0, job_valid=True):
    """The error word of those fields (RAS unit microarchitecture, "Error word and record")."""
    return src << 27 | cls << 24 | queue << 19 | int(job_valid) << 18 | core << 16 | addr


def word_fields(word):
    """The error word's fields (RAS unit microarchitecture, "Error word and record")."""
    return {"addr": word & 0xFFFF, "core": (word >> 16) & 3, "job_valid": (word >> 18) & 1,
            "queue": (word >> 19) & 7, "cls": (word >> 24) & 7, "src": (word >> 27) & 0x1F}


class HceIndepRasBase(HceIndepBase):
    """Cases of traffic with one error each; halt and restart; log and counters."""

    def start(self):
        super().start()
        self.fails = []               # (queue, record) of every record with an error status
        self.case_jobs = {}           # (queue, sq_index) -> descriptor of the running case
        self.submitted = 0
        self.records_seen = 0
        self.halts = {True: 0, False: 0}
        self.log_overflow = False
        self.records_lost = 0         # record writes that failed, as CPL_FAIL_IDX names them
        self.case_lost = []           # (queue, sq_index, LAST_ERR) of the running case
        self.abandoned = 0            # jobs of queues set up again after a hang
        self.errors_shown = 0
        self.env.driver.record_listeners.append(self._on_record)
        model = self.env.model
        observe = model.observe

        def relaxed(q, rec):
            # A job whose descriptor bytes were lost or never used has tag and opcode 0
            # (programming model, "Error statuses"): not the model's prediction.
            exp = model.queues[q].outstanding.get(rec.sq_index)
            if exp is not None and rec.status in exp.alt_status and rec.status in _DESC_LOST:
                exp.tag = None
                exp.opcode = None
            return observe(q, rec)

        model.observe = relaxed

    def _on_record(self, q, rec, cycle):
        self.records_seen += 1
        if rec.status != qm.ST_OK:
            self.fails.append((q, rec))
        elif rec.detail != 0:
            self.error(f"q={q} sq_index={rec.sq_index}: ST_OK with detail 0x{rec.detail:08x}")

    def case_done(self, what):
        """A progress line per case (a simulation stopped by its wall-clock limit still shows
        which cases ran), with the errors the case added."""
        errors = self.env.all_errors() + self.failures
        new = errors[self.errors_shown:]
        self.errors_shown = len(errors)
        self.report(f"{self.get_type_name()}: case {what}: "
                    + ("; ".join(new)[:600] if new else "no error"))

    async def set_policy(self, halt):
        """Every queue halts on error (halt) or goes on."""
        env = self.env
        for q in range(env.cfg.num_queues):
            env.model.queues[q].halt_on_err = halt
            await env.csr.qwrite(q, HceRegs.QCTRL, HceRegs.qctrl_value(True, halt))

    async def submit_case(self, per_queue, job_fn, alt_status=()):
        """per_queue jobs from job_fn(q) on every queue; every one may be the failing job,
        which ends with one of alt_status (the statuses the case's event gives a job)."""
        env = self.env
        for q in range(env.cfg.num_queues):
            descs = [job_fn(q) for _ in range(per_queue)]
            exps = await env.driver.submit(q, descs)
            self.submitted += len(descs)
            for desc, exp in zip(descs, exps):
                exp.alt_status = tuple(alt_status)
                self.case_jobs[(q, exp.sq_index)] = desc

    async def finish_case(self, halt, max_idle=20_000):
        """Wait for every record; a halted queue is checked against the halt bound and
        restarted from SQ_HEAD. Returns the failing records of the case."""
        env = self.env
        cfg = env.cfg
        model = env.model
        restarted = set()
        idle = 0
        seen = self.records_seen
        while not model.all_done():
            await ClockCycles(env.clk, 200)
            if self.records_seen != seen:
                seen = self.records_seen
                idle = 0
            else:
                idle += 200
            for q, rec in list(self.fails):
                if not halt or (q, rec.sq_index) in restarted:
                    continue
                if not model.queues[q].outstanding:
                    continue
                qs = await env.csr.qread(q, HceRegs.QSTATUS)
                if not qs & HceRegs.QSTATUS_HALTED or qs & HceRegs.QSTATUS_BUSY:
                    continue
                restarted.add((q, rec.sq_index))
                # The halt point is the first descriptor after the failing one without a
                # record (the queue is idle: every descriptor handed on has completed);
                # SQ_HEAD must name it, and the descriptors from it on are held. The last
                # record written may still be on its way to the driver.
                await ClockCycles(env.clk, 100)
                first = (rec.sq_index + 1) % model.queues[q].sq_size
                halt_index, stray = model.halt_point(q, first)
                after = (halt_index - first) % model.queues[q].sq_size
                bound = 2 * cfg.num_cores + 6
                if after > bound:
                    self.error(f"q={q}: {after} descriptors handed on after the failing "
                               f"sq_index {rec.sq_index}, halt bound {bound}")
                if stray:
                    self.error(f"q={q}: descriptors {stray} completed after the halt although "
                               f"sq_index {halt_index} before them has not")
                head = await env.csr.qread(q, HceRegs.SQ_HEAD)
                if head != halt_index:
                    self.error(f"q={q}: SQ_HEAD {head} at the halt after sq_index "
                               f"{rec.sq_index}; the first descriptor without a record is "
                               f"{halt_index}")
                held = model.halt_at(q, halt_index)
                for exp in held:
                    self.case_jobs.pop((q, exp.sq_index), None)
                await env.csr.qwrite(q, HceRegs.QCTRL, HceRegs.qctrl_value(True, True)
                                     | HceRegs.QCTRL_RESTART)
                model.restart(q, held)
                self.halts[True] += 1
                idle = 0
            if idle >= 4000 and idle % 4000 == 0:
                await self._record_losses()
            if idle > max_idle:
                await self._abandon(max_idle, halt)
                break
        await ClockCycles(env.clk, 40)
        if halt:
            # A queue whose failing job's followers had all been handed on halts with nothing
            # held: it must still read HALTED, and RESTART lets it take the next case's work.
            for q in sorted({q for q, rec in self.fails
                             if (q, rec.sq_index) not in restarted}):
                qs = await env.csr.qread(q, HceRegs.QSTATUS)
                if not qs & HceRegs.QSTATUS_HALTED:
                    self.error(f"q={q}: QSTATUS 0x{qs:08x} not halted after an error with "
                               f"HALT_ON_ERR")
                await env.csr.qwrite(q, HceRegs.QCTRL, HceRegs.qctrl_value(True, True)
                                     | HceRegs.QCTRL_RESTART)
                model.queues[q].halted = False
                self.halts[True] += 1
        fails = [(q, rec) for q, rec in self.fails if (q, rec.sq_index) in self.case_jobs]
        if fails and not halt:
            self.halts[False] += 1
        self.fails = []
        self.case_jobs = {}
        return fails

    async def _abandon(self, max_idle, halt):
        """No record for max_idle cycles: report each stuck queue's state, then set it up again
        on fresh rings so that the later cases still run (its jobs count as lost)."""
        env = self.env
        for q in range(env.cfg.num_queues):
            st = env.model.queues[q]
            if not st.outstanding:
                continue
            qs = await env.csr.qread(q, HceRegs.QSTATUS)
            head = await env.csr.qread(q, HceRegs.SQ_HEAD)
            tail = await env.csr.qread(q, HceRegs.CQ_TAIL)
            qerr = await env.csr.qread(q, QERR)
            self.error(f"q={q}: no record for {max_idle} aclk cycles: QSTATUS 0x{qs:08x} "
                       f"SQ_HEAD {head} CQ_TAIL {tail} QERR 0x{qerr:x}; outstanding "
                       f"{sorted(st.outstanding)}")
            self.abandoned += len(st.outstanding)
            for index in st.outstanding:
                self.case_jobs.pop((q, index), None)
            await env.driver.setup_queue(q, sq_log2=5, cq_log2=5, halt_on_err=halt)

    async def _record_losses(self):
        """A queue stopped with QERR.CPL_FAIL: its record write failed ("Failed completion
        record"). The slot is stepped over, the descriptor named by CPL_FAIL_IDX counts as
        reported, and RESTART lets the queue go on."""
        env = self.env
        model = env.model
        for q in range(env.cfg.num_queues):
            if not model.queues[q].outstanding:
                continue
            qerr = await env.csr.qread(q, QERR)
            if not qerr & 1:
                continue
            idx = await env.csr.qread(q, CPL_FAIL_IDX)
            qs = await env.csr.qread(q, HceRegs.QSTATUS)
            index = idx >> 16
            last = (qs >> HceRegs.QSTATUS_ERR_LSB) & 0xFF
            if index not in model.queues[q].outstanding:
                self.error(f"q={q}: CPL_FAIL_IDX 0x{idx:08x} names no outstanding descriptor")
                continue
            model.record_lost(q, index, last)
            env.driver.skip_record(q)
            self.records_lost += 1
            self.case_lost.append((q, index, last))
            # The queue stopped at the lost record: the descriptors after it without a
            # record are held (SQ_HEAD must name the first of them) until RESTART.
            halt_index, _ = model.halt_point(q, (index + 1) % model.queues[q].sq_size)
            head = await env.csr.qread(q, HceRegs.SQ_HEAD)
            if head != halt_index:
                self.error(f"q={q}: SQ_HEAD {head} after the lost record of sq_index {index}; "
                           f"the first descriptor without a record is {halt_index}")
            held = model.halt_at(q, halt_index)
            await env.csr.qwrite(q, HceRegs.QCTRL, HceRegs.qctrl_value(
                True, model.queues[q].halt_on_err) | HceRegs.QCTRL_RESTART)
            model.restart(q, held)

    async def read_log(self):
        """Every record in the error log, popped: a list of (word0, word1)."""
        recs = []
        _, st0 = await self.raw_read(ERRLOG_STATUS)
        self.log_overflow = bool(st0 & LOG_OVERFLOW)
        for _ in range(40):
            _, st = await self.raw_read(ERRLOG_STATUS)
            if not st & LOG_VALID:
                await ClockCycles(self.env.clk, 8)
                _, st = await self.raw_read(ERRLOG_STATUS)
                if not st & LOG_VALID:
                    break
            _, w0 = await self.raw_read(ERRLOG_HEAD0)
            _, w1 = await self.raw_read(ERRLOG_HEAD1)
            recs.append((w0, w1))
            await self.raw_write(ERRLOG_POP, 1)
            await ClockCycles(self.env.clk, 4)
        if self.log_overflow:
            await self.raw_write(ERRLOG_STATUS, LOG_OVERFLOW)
        return recs

    def check_failure(self, what, fails, statuses, src, cls, counts=(1, 1), log=None,
                      words=None):
        """The case's failing records: their number within counts, each status in statuses,
        detail naming src, cls, job_valid and the job's queue, and a log record each (unless
        ERRLOG_STATUS.OVERFLOW was set: the programming model's "Error word" allows it) with
        the detail's error word and the job's sq_index. words: {(queue, sq_index): (detail,
        log word 0)} of records whose whole detail and log word the case knows; the two
        differ where the log has an address that the detail has not (a descriptor error)."""
        if not counts[0] <= len(fails) <= counts[1]:
            self.error(f"{what}: {len(fails)} failing records "
                       f"{[(q, hex(r.status)) for q, r in fails]}, expected {counts[0]} to "
                       f"{counts[1]}")
        logged = list(log or [])
        for q, rec in fails:
            f = word_fields(rec.detail)
            if rec.status not in statuses or f["src"] != src or f["cls"] != cls or \
                    not f["job_valid"] or f["queue"] != q or rec.out_bytes != 0:
                self.error(f"{what}: q={q} sq_index={rec.sq_index} status 0x{rec.status:02x} "
                           f"detail 0x{rec.detail:08x} ({f}) out_bytes {rec.out_bytes}; "
                           f"expected status {[hex(s) for s in statuses]} source {src} "
                           f"class {cls} queue {q}")
            want_detail, want_log = (words or {}).get((q, rec.sq_index),
                                                      (rec.detail, rec.detail))
            if rec.detail != want_detail:
                self.error(f"{what}: q={q} sq_index={rec.sq_index} detail 0x{rec.detail:08x}, "
                           f"expected 0x{want_detail:08x}")
            if log is not None:
                match = [e for e in logged if e[0] == want_log and e[1] & 0xFFFF ==
                         rec.sq_index]
                if not match and not self.log_overflow:
                    self.error(f"{what}: no error log record for q={q} sq_index="
                               f"{rec.sq_index} word 0x{want_log:08x} (log {logged})")
                elif match:
                    logged.remove(match[0])
