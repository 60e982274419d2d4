"""One and two flipped bits in each protected aclk RAM and each core parity group, under traffic
on every queue, with both halt policies and restart (the RAMs and the parity groups are two
tests, each in a simulation of its own).

RAS unit microarchitecture ("Injection", "Acceptance per injection", "Counters", "Error log")
and the programming model ("Errors, isolation and recovery"). Each case arms one injection
(INJ_PREFETCH, INJ_RDBUF, INJ_WRBUF: a random data bit, on the next write or the next read;
INJ_PAR[c] of a random core: each parity group with PAR_INJ_CHECK, PAR_INJ_DATA and
PAR_INJ_TWO), sets every queue to halt or to go on, and runs OP_HASH jobs on every queue:
* one bit: every job ends ST_OK with its output right, the RAM's CORR count rises, DONE is
  set, no log record (RAS_CTRL.LOG_CORR is 0);
* two bits: exactly one job ends with the RAM's ST_ECC_* status (ST_ECC_DESC, ST_ECC_RDBUF,
  ST_ECC_WRBUF), out_bytes 0, detail naming the source, class UNCORR, job_valid and its
  queue, one error log record with that word and its sq_index, the UNCORR count rises; every
  other job ends ST_OK;
* a parity injection (SHA-384/512 traffic, with SHA-3 and SHA-256 for the bank and the
  capture register): one job (two for a state-bank lane of a dual-lane pair) ends
  ST_STATE_PARITY with the group's source and class PARITY, PAR_CNT rises.
* the error log (a read error of one job makes the record): one bit reads corrected and
  counts, two bits give HEAD_UNCORR, RAS_CAUSE.LOG_ECC and an UNCORR count.
* the key store (INJ_KEY, a 64-byte key so that every word of the slot is fetched, with
  HMAC jobs on that slot from every queue): on the next write (the key's load) or the next
  read (a fetch). One bit: every MAC ends ST_OK with the library's output and CNT_KEY.CORR
  rises. Two bits on a read: exactly that fetch's job ends ST_ECC_KEY; on the load's write:
  every job on the slot does (the word stays bad until the slot is loaded again, key store
  microarchitecture, "Scrubbing and errors"); each with detail {KEY, UNCORR, job_valid,
  queue}, its log record naming the slot's word, and CNT_KEY.UNCORR rises.
A halting queue must stop within the halt bound and finish after RESTART. The context store
and node stack injections are not in this test: they need the context store and the
sequencer's node stack.
Reports PERF ras_injections_run and ras_jobs_lost.
"""

import hce_queue_model as qm
from hce_tb_memory import AXI_SLVERR
import tc_indep_base as ib
import tc_indep_ras_base as rb
from tc_indep_ras_base import HceIndepRasBase

_RAMS = {"PREFETCH": qm.ST_ECC_DESC, "RDBUF": qm.ST_ECC_RDBUF, "WRBUF": qm.ST_ECC_WRBUF}
# Parity groups (par_grp_e) and the highest word index the group has.
# CONST is the one register const_q (RAS unit microarchitecture, "Parity of the core's
# registers"), so its only word is 0.
GROUPS = {"BANK": (0, 24), "CHAIN": (1, 7), "BLKBUF": (2, 15), "PRECOMP": (3, 1),
           "CONST": (4, 0), "CAPTURE": (5, 7)}
_SHA2 = (qm.MODE_SHA256, qm.MODE_SHA512, qm.MODE_SHA384, qm.MODE_SHA224)
_HMAC = (qm.MODE_SHA256, qm.MODE_SHA384, qm.MODE_SHA512)
ERR_CAUSE_RAS = 1 << 2  # ERR_CAUSE.RAS


class HceIndepRasInjectTest(HceIndepRasBase):
    """Every aclk RAM and the error log, one and two bits."""

    max_cycles = 540_000

    async def body(self):
        env = self.env
        cfg = env.cfg
        rng = env.rng
        self.start()
        await self.setup_queues(sq_log2=5, cq_log2=5)
        cases = self.cases()
        rng.shuffle(cases)
        run = 0
        for i, case in enumerate(cases):
            halt = i % 2 == 0
            await self.set_policy(halt)
            if case[0] == "ERRLOG":
                await self._log_case(case[1], halt)
            elif case[0] == "KEY":
                await self._key_case(case[1], halt)
            elif case[0] in _RAMS:
                await self._ram_case(case[0], case[1], halt)
            else:
                await self._par_case(case[0], case[1], halt, rng.randrange(cfg.num_cores))
            run += 1
            self.case_done(f"{case[0]} {case[1]} {'halt' if halt else 'go on'}")
        lost = self.submitted - self.records_seen - self.records_lost
        if lost:
            self.error(f"{lost} descriptors without a completion record")
        self.report(f"PERF ras_injections_run {run}")
        self.report(f"PERF ras_jobs_lost {lost}")
        await env.driver.check_and_clear_irqs()
        self.report(f"{self.get_type_name()} ({cfg.name}): {env.cpl_sb.summary()}")

    @staticmethod
    def cases():
        """(target, one or two bits) of every aclk RAM, the error log and the key store."""
        return [(ram, double) for ram in tuple(_RAMS) + ("ERRLOG", "KEY")
                for double in (False, True)]

    def _hash_job(self, q):
        rng = self.env.rng
        return self.env.gen.hash_job(rng.choice(_SHA2 + (qm.MODE_SHA3_256,)),
                                     rng.randint(100, 700))

    async def _inj_done(self, addr, what):
        _, v = await self.raw_read(addr)
        if not v & rb.INJ_DONE or v & rb.INJ_ARM:
            self.error(f"{what}: injection register 0x{v:08x}: not applied (ARM 1 or DONE 0)")
            await self.raw_write(addr, 0)
        await self.raw_write(addr, rb.INJ_DONE)

    async def _ram_case(self, ram, double, halt):
        rng = self.env.rng
        what = f"{ram} {'two bits' if double else 'one bit'} {'halt' if halt else 'go on'}"
        _, cnt0 = await self.raw_read(rb.CNT[ram])
        b0 = rng.randrange(64)
        b1 = (b0 + rng.randint(1, 63)) % 64
        on_read = rng.random() < 0.5
        await self.raw_write(rb.INJ[ram], rb.INJ_ARM | (rb.INJ_ON_READ if on_read else 0)
                             | (rb.INJ_DOUBLE if double else 0) | (b0 << 8) | (b1 << 16))
        await self.submit_case(2, self._hash_job,
                               alt_status=(_RAMS[ram],) if double else ())
        fails = await self.finish_case(halt)
        await self._inj_done(rb.INJ[ram], what)
        _, cnt1 = await self.raw_read(rb.CNT[ram])
        log = await self.read_log()
        corr = (cnt1 & 0xFFFF) - (cnt0 & 0xFFFF)
        uncorr = (cnt1 >> 16) - (cnt0 >> 16)
        lost, self.case_lost = self.case_lost, []
        if double and ram == "WRBUF" and lost:
            # The flipped beat was a completion record's: a failed record write.
            if fails or len(lost) != 1 or lost[0][2] != qm.ST_ECC_WRBUF:
                self.error(f"{what}: records {[(q, hex(r.status)) for q, r in fails]}, "
                           f"record losses {lost}: expected one loss with ST_ECC_WRBUF")
            q, index, _ = lost[0]
            if not [w for w in log if rb.word_fields(w[0])["src"] == rb.SRC["WRBUF"]
                    and w[1] & 0xFFFF == index]:
                self.error(f"{what}: no WRBUF log record for the lost record of q={q} "
                           f"sq_index={index}")
        elif double:
            self.check_failure(what, fails, (_RAMS[ram],), rb.SRC[ram], rb.CLS_UNCORR, log=log)
            for q, rec in fails:
                if ram == "PREFETCH" and (rec.tag or rec.opcode):
                    self.error(f"{what}: ST_ECC_DESC record with tag 0x{rec.tag:x} opcode "
                               f"0x{rec.opcode:x}: a poisoned descriptor's fields are unused")
            if uncorr < 1:
                self.error(f"{what}: CNT_{ram}.UNCORR did not rise ({cnt0:08x} -> {cnt1:08x})")
        else:
            if fails:
                self.error(f"{what}: records {[(q, hex(r.status)) for q, r in fails]}")
            if corr < 1 or uncorr:
                self.error(f"{what}: CNT_{ram} {cnt0:08x} -> {cnt1:08x}: CORR must rise, "
                           f"UNCORR must not")
            if log:
                self.error(f"{what}: error log records {log} for a corrected error")

    async def _key_case(self, double, halt, on_read=None):
        """INJ_KEY with one or two bits; on the next read or write (at random when None)."""
        env = self.env
        rng = env.rng
        if on_read is None:
            on_read = rng.random() < 0.5
        what = (f"KEY {'two bits' if double else 'one bit'} on the next "
                f"{'read' if on_read else 'write'} {'halt' if halt else 'go on'}")
        slot = rng.randrange(env.cfg.num_keys)
        policy = ib.policy_word(_HMAC)
        key = bytes(rng.getrandbits(8) for _ in range(64))
        _, cnt0 = await self.raw_read(rb.CNT["KEY"])
        b0 = rng.randrange(72)
        b1 = (b0 + rng.randint(1, 71)) % 72
        arm = rb.INJ_ARM | (rb.INJ_ON_READ if on_read else 0) | \
            (rb.INJ_DOUBLE if double else 0) | (b0 << 8) | (b1 << 16)
        if on_read:
            await self.load_key(slot, key, policy, via_csr=rng.random() < 0.5)
            await self.raw_write(rb.INJ["KEY"], arm)
        else:
            await self.raw_write(rb.INJ["KEY"], arm)
            await self.load_key(slot, key, policy, via_csr=rng.random() < 0.5)
        per_queue = 2
        await self.submit_case(per_queue, lambda q: self.mac_job(rng.choice(_HMAC), slot,
                                                                 rng.randint(0, 400)),
                               alt_status=(qm.ST_ECC_KEY,) if double else ())
        fails = await self.finish_case(halt)
        await self._inj_done(rb.INJ["KEY"], what)
        _, cnt1 = await self.raw_read(rb.CNT["KEY"])
        log = await self.read_log()
        corr = (cnt1 & 0xFFFF) - (cnt0 & 0xFFFF)
        uncorr = (cnt1 >> 16) - (cnt0 >> 16)
        jobs = per_queue * env.cfg.num_queues
        if double:
            # A halted queue's jobs after the failing one may be held back and restarted, so
            # a bad stored word fails one job of the slot per queue at least.
            counts = (1, 1) if on_read else (1, jobs)
            self.check_failure(what, fails, (qm.ST_ECC_KEY,), rb.SRC["KEY"], rb.CLS_UNCORR,
                               counts=counts, log=log)
            for w0, _ in log:
                f = rb.word_fields(w0)
                if f["src"] == rb.SRC["KEY"] and (f["addr"] >> 3) != slot:
                    self.error(f"{what}: log word 0x{w0:08x} names word {f['addr']:#x}, not "
                               f"a word of slot {slot}")
            if uncorr < 1:
                self.error(f"{what}: CNT_KEY.UNCORR did not rise ({cnt0:08x} -> {cnt1:08x})")
            # RAS_CAUSE.UNCORR is enabled out of reset, so ERR_CAUSE.RAS is set (CSR periphery
            # specification, "Error causes").
            _, err_cause = await self.raw_read(ib.ERR_CAUSE)
            if not err_cause & ERR_CAUSE_RAS:
                self.error(f"{what}: ERR_CAUSE 0x{err_cause:02x}: RAS not set")
            await self.raw_write(ib.ERR_CAUSE, ERR_CAUSE_RAS)
            # Load the slot again so that no later job meets the bad word.
            await self.load_key(slot, key, policy, via_csr=False)
        else:
            if fails:
                self.error(f"{what}: records {[(q, hex(r.status)) for q, r in fails]}")
            if corr < 1 or uncorr:
                self.error(f"{what}: CNT_KEY {cnt0:08x} -> {cnt1:08x}: CORR must rise, "
                           f"UNCORR must not")
            if log:
                self.error(f"{what}: error log records {log} for a corrected error")

    async def _par_case(self, grp, kind, halt, core):
        rng = self.env.rng
        code, last = GROUPS[grp]
        what = f"{grp} core {core} kind {kind} {'halt' if halt else 'go on'}"
        _, cnt0 = await self.raw_read(rb.PAR_CNT)
        w0 = rng.randint(0, min(last, 7))
        w1 = (w0 + 1) % (min(last, 7) + 1)
        addr = rb.INJ_PAR0 + 4 * core
        await self.raw_write(addr, rb.INJ_ARM | (code << 4) | (kind << 8)
                             | (rng.randrange(64) << 10) | (w0 << 16) | (w1 << 24))
        # SHA-384/512 traffic (64-bit words, no dual-lane pairs) on every queue, so that every
        # core runs every group in both 32-bit halves; the bank and the capture register are
        # used by SHA-3 too, and SHA-256 pairs may put a bank error on both lanes.
        modes = (qm.MODE_SHA512, qm.MODE_SHA384)
        if grp in ("BANK", "CAPTURE"):
            modes += (qm.MODE_SHA3_256, qm.MODE_SHA256)
        await self.submit_case(3, lambda q: self.env.gen.hash_job(rng.choice(modes),
                                                                  rng.randint(100, 700)),
                               alt_status=(qm.ST_STATE_PARITY,))
        fails = await self.finish_case(halt)
        await self._inj_done(addr, what)
        _, cnt1 = await self.raw_read(rb.PAR_CNT)
        log = await self.read_log()
        self.check_failure(what, fails, (qm.ST_STATE_PARITY,), rb.SRC[grp], rb.CLS_PARITY,
                           counts=(1, 2 if grp == "BANK" else 1), log=log)
        for q, rec in fails:
            if rb.word_fields(rec.detail)["core"] != core:
                self.error(f"{what}: detail 0x{rec.detail:08x} names another core")
        if (cnt1 & 0xFFFF) <= (cnt0 & 0xFFFF):
            self.error(f"{what}: PAR_CNT did not rise ({cnt0:x} -> {cnt1:x})")

    async def _log_case(self, double, halt):
        """A flipped bit in the next error log record written: a read error of one job makes
        the record. One bit: the head reads corrected, CNT_ERRLOG.CORR rises. Two bits:
        ERRLOG_STATUS.HEAD_UNCORR, RAS_CAUSE.LOG_ECC, CNT_ERRLOG.UNCORR; no job affected."""
        env = self.env
        rng = env.rng
        what = f"ERRLOG {'two bits' if double else 'one bit'}"
        _, cnt0 = await self.raw_read(rb.CNT["ERRLOG"])
        await self.raw_write(rb.RAS_CAUSE, 0x7FF)
        b0 = rng.randrange(32)
        await self.raw_write(rb.INJ["ERRLOG"], rb.INJ_ARM | (rb.INJ_DOUBLE if double else 0)
                             | (b0 << 8) | ((b0 + 1) << 16))
        q = rng.randrange(env.cfg.num_queues)
        victim = self._hash_job(q)
        env.mem.add_fault(victim.src_addr + rng.randrange(victim.src_len), 1, AXI_SLVERR,
                          False)
        exps = await env.driver.submit(q, [victim])
        self.submitted += 1
        self.case_jobs[(q, exps[0].sq_index)] = victim
        await self.submit_case(2, self._hash_job, alt_status=())
        fails = await self.finish_case(halt)
        env.mem.clear_faults()
        await self._inj_done(rb.INJ["ERRLOG"], what)
        _, st = await self.raw_read(rb.ERRLOG_STATUS)
        _, w0 = await self.raw_read(rb.ERRLOG_HEAD0)
        log = await self.read_log()
        _, cnt1 = await self.raw_read(rb.CNT["ERRLOG"])
        _, cause = await self.raw_read(rb.RAS_CAUSE)
        if len(fails) != 1 or fails[0][1].status != qm.ST_RD_SLVERR:
            self.error(f"{what}: records {[(q, hex(r.status)) for q, r in fails]}, expected "
                       f"one ST_RD_SLVERR")
        if double:
            if not st & rb.LOG_HEAD_UNCORR or not cause & (1 << 10) or \
                    (cnt1 >> 16) <= (cnt0 >> 16):
                self.error(f"{what}: ERRLOG_STATUS 0x{st:08x} RAS_CAUSE 0x{cause:03x} "
                           f"CNT_ERRLOG {cnt0:08x} -> {cnt1:08x}: expected HEAD_UNCORR, "
                           f"LOG_ECC and an UNCORR count")
        else:
            if st & rb.LOG_HEAD_UNCORR or (cnt1 & 0xFFFF) <= (cnt0 & 0xFFFF) or len(log) != 1:
                self.error(f"{what}: ERRLOG_STATUS 0x{st:08x} log {log} CNT_ERRLOG "
                           f"{cnt0:08x} -> {cnt1:08x}: expected one record, corrected and "
                           f"counted")
            if fails and w0 != fails[0][1].detail:
                self.error(f"{what}: corrected head word 0x{w0:08x}, the job's detail "
                           f"0x{fails[0][1].detail:08x}")
