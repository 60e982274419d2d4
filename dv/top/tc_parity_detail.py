"""The detail word of an ST_STATE_PARITY record against its error log record, per parity group.

Programming model ("Error word": a record's detail is the error word of the job's first RAS
error, the same as word 0 of its log record; sources CHAIN 9, BLKBUF 10, PRECOMP 11, CONST 12,
CAPTURE 13) and RAS unit microarchitecture ("Error sources", "Injection", "Parity of the core's
registers"). For each of the groups CHAIN, BLKBUF, PRECOMP, CONST and CAPTURE, in a random
order: INJ_PAR of every core is armed with that GROUP, KIND PAR_INJ_CHECK, WORD0 0 and BIT 0
(the lower half of word 0), then one SHA-512 job of 300 bytes runs. It must end ST_STATE_PARITY
with no output, its detail naming the group's source, class PARITY, its core, job_valid and its
queue, with address 0 (word 0, lower half) for BLKBUF, PRECOMP and CAPTURE (CONST reports the
constant ROM address, with bit 8 clear for the lower half; CHAIN the word of H0..H7 it
checked), and the error log (read through
ERRLOG_STATUS, ERRLOG_HEAD0/1 and ERRLOG_POP) must hold one record of that job (its sq_index)
whose word 0 equals the detail. PAR_CNT rises; the injection of the job's core reads DONE, the
other cores' are disarmed. A SHA-512 job after the last group ends ST_OK (hashlib).
"""

import os

import hce_queue_model as qm
import hce_ras_model as ram
import tc_indep_ras_base as rb
from tc_indep_ras_base import HceIndepRasBase
from tc_ras_arm_reset_base import par_word

JOB_BYTES = 300
BIT = 0
WORD0 = 0
# Groups whose address field is not the injected word's index: CONST reports the constant ROM
# address; CHAIN's word numbering (H0..H7 across chain_a and chain_e, read at the serial add's
# head word) is not the injection's WORD index by the specification's text, so only the
# detail's equality with the log record pins it.
UNPINNED = ("CONST", "CHAIN")
# CONST's address bit 8 names the upper 32-bit half (RAS unit microarchitecture, "Error
# sources"): clear for an injection into bit 0.
CONST_UPPER_BIT = 1 << 8
GROUPS = {"CHAIN": ram.PAR_GRP_CHAIN, "BLKBUF": ram.PAR_GRP_BLKBUF,
          "PRECOMP": ram.PAR_GRP_PRECOMP, "CONST": ram.PAR_GRP_CONST,
          "CAPTURE": ram.PAR_GRP_CAPTURE}


class HceParityDetailTest(HceIndepRasBase):
    """ST_STATE_PARITY detail equals the log record's word 0, groups 1 to 5."""

    max_cycles = 60_000

    async def body(self):
        env = self.env
        cfg = env.cfg
        rng = env.rng
        self.report(f"{self.get_type_name()} ({cfg.name}): seed HCE_SEED="
                    f"{os.environ.get('HCE_SEED', '1')} (rerun with that HCE_SEED)")
        self.start()
        await self.setup_queues(sq_log2=3, cq_log2=3)
        names = list(GROUPS)
        rng.shuffle(names)
        for name in names:
            await self._group(name, rng.randrange(cfg.num_queues))
            self.case_done(name)
        await env.driver.submit(0, [env.gen.hash_job(qm.MODE_SHA512, JOB_BYTES)])
        await env.driver.wait_all(max_idle=20_000)
        await env.driver.check_and_clear_irqs()
        self.report(f"{self.get_type_name()} ({cfg.name}): {env.cpl_sb.summary()}, "
                    f"{env.digest_sb.checked} digests checked")

    async def _group(self, name, q):
        env = self.env
        cores = range(env.cfg.num_cores)
        src = rb.SRC[name]
        _, cnt0 = await self.raw_read(rb.PAR_CNT)
        for core in cores:
            await self.raw_write(rb.INJ_PAR0 + 4 * core,
                                 par_word(GROUPS[name], ram.PAR_INJ_CHECK, BIT, WORD0))
        exp = (await env.driver.submit(q, [env.gen.hash_job(qm.MODE_SHA512, JOB_BYTES)]))[0]
        self.submitted += 1
        exp.status = qm.ST_STATE_PARITY
        exp.out_bytes = 0
        exp.output = b""
        exp.irq = True
        self.case_jobs[(q, exp.sq_index)] = exp.desc
        fails = await self.finish_case(halt=False)
        _, cnt1 = await self.raw_read(rb.PAR_CNT)
        done = []
        for core in cores:
            addr = rb.INJ_PAR0 + 4 * core
            _, value = await self.raw_read(addr)
            if value & rb.INJ_DONE:
                done.append(core)
            if value & rb.INJ_ARM:
                await self.raw_write(addr, 0)
            await self.raw_write(addr, rb.INJ_DONE)
        log = await self.read_log()
        if len(fails) != 1:
            self.error(f"{name}: {len(fails)} failing records, expected the one SHA-512 job")
            return
        _, rec = fails[0]
        f = rb.word_fields(rec.detail)
        want_addr = None if name in UNPINNED else WORD0
        if f["src"] != src or f["cls"] != rb.CLS_PARITY or not f["job_valid"] or \
                f["queue"] != q or (want_addr is not None and f["addr"] != want_addr):
            self.error(f"{name}: q={q} sq_index={rec.sq_index} detail 0x{rec.detail:08x} "
                       f"(source {f['src']}, class {f['cls']}, job_valid {f['job_valid']}, "
                       f"queue {f['queue']}, address {f['addr']:#x}); expected source {src}, "
                       f"class {rb.CLS_PARITY}, job_valid 1, queue {q}"
                       + (f", address {want_addr:#x}" if want_addr is not None else ""))
        if name == "CONST" and f["addr"] & CONST_UPPER_BIT:
            self.error(f"{name}: detail address {f['addr']:#x} names the upper half, the "
                       f"injection was into bit {BIT} (lower half)")
        if [f["core"]] != done:
            self.error(f"{name}: detail names core {f['core']}, the injections applied "
                       f"(DONE) are those of cores {done}")
        # The job's record: word 0 the same error word (job_valid 1, its queue), word 1 its
        # sq_index.
        mine = [w0 for w0, w1 in log if w0 == rec.detail and w1 & 0xFFFF == rec.sq_index]
        if len(mine) != 1:
            self.error(f"{name}: q={q} sq_index={rec.sq_index} detail 0x{rec.detail:08x}: "
                       f"{len(mine)} error log records with that word 0 and sq_index, expected "
                       f"one (log words 0 and 1: {[(hex(a), hex(b)) for a, b in log]})")
        if (cnt1 & 0xFFFF) <= (cnt0 & 0xFFFF):
            self.error(f"{name}: PAR_CNT did not rise ({cnt0:x} -> {cnt1:x})")
