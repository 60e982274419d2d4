"""A double-bit error in an idle key slot found by the key store's scrubber.

RAS unit microarchitecture ("Scrubbing", "Injection", "Counters", "Interrupt", "Error word and
record") and key store microarchitecture ("Scrubbing and errors"). Every walk is off while the
error is planted: INJ_KEY with DOUBLE and two distinct data bits, on the next write of the
RAM, then the LOAD of a 64-byte key into a random slot other than 0 takes the flips (DONE must be set). Then
the KEY walk alone is enabled (SCRUB_CTRL.INTERVAL 16) until SCRUB_STATUS.PASS of the key store
is set, within the bound of a pass, and turned off. The test expects:

* the scrubber's result for an uncorrectable word: an UNCORR event with job_valid 0, the word
  left as it is (SCRUB_STATUS.FIXED of the key store stays 0), RAS_CAUSE.SCRUB_UNCORR set and
  RAS_CAUSE.UNCORR not set (that bit is for a word read by a job);
* CNT_KEY: CORR 0, UNCORR at least 1 (each pass finds the word again);
* the error log: one record per counted event (unless it overflowed), each KEY UNCORR with
  job_valid 0 and the address {slot, word} of a word of the loaded slot, all naming the same
  word;
* the word is then found by its next user: an HMAC-SHA-512 job on the slot (its fetch reads
  all eight words) ends ST_ECC_KEY with out_bytes 0 and the detail {KEY, UNCORR, job_valid,
  its queue} (its address, the same word: HceKeyScrubDetailTest), one more UNCORR count, a log record with that word and its
  sq_index, and RAS_CAUSE.UNCORR set;
* a new LOAD of the slot (no injection) writes every word: HMAC-SHA-512 and KMAC256 jobs on it
  end ST_OK with the libraries' MACs (the queue model and the digest scoreboard), and CNT_KEY
  counts nothing more.
"""

from cocotb.triggers import ClockCycles

import hce_queue_model as qm
import hce_ras_model as rm
from hce_key_test_base import HceKeyTestBase
from hce_ras_test_base import LOG_SETTLE_CYCLES, HceRasTestBase

INTERVAL = 16
KEY_BIT = 2                # SCRUB_CTRL.ENABLE, SCRUB_STATUS.PASS and FIXED bit of the key store
FIXED_LSB = 16
KEY_WORD_BITS = 3          # key store address {slot, word}, eight words a slot
KEY_DATA_BITS = 64
ECLK_PER_ACLK = 1.25       # the specification's clocks: 2.5 ns against 2.0 ns
ALL_MODES = 0x3F | (0xF << 16) | (0xFF << 24)


class HceKeyScrubUncorrTest(HceRasTestBase, HceKeyTestBase):
    """Key scrubber finds an uncorrectable word: report, counters, log, next user, reload."""

    max_cycles = 600_000

    def check_detail_addr(self, rec, word, words, slot):
        """The failed fetch's detail address (HceKeyScrubDetailTest checks it)."""

    async def _walk_pass(self):
        """Enable the key walk until PASS; returns SCRUB_STATUS (0 when PASS never came)."""
        env = self.env
        await self.wr("SCRUB_STATUS", 0xF << FIXED_LSB | 0xF)
        await self.wr("SCRUB_CTRL", INTERVAL << 16 | 1 << KEY_BIT)
        # A pass over D words takes at most D x INTERVAL cycles on an idle port (RAS unit
        # microarchitecture, "Scrubbing"); the bound allows twice the words (a slot of 16
        # words) and twice the interval, and the walk's start.
        words = 2 * env.cfg.num_keys << KEY_WORD_BITS
        bound = int(words * 2 * (INTERVAL + 2) * ECLK_PER_ACLK) + 5000
        status = 0
        for _ in range(bound // 100 + 1):
            status = await self.rd("SCRUB_STATUS")
            if status & 1 << KEY_BIT:
                break
            await ClockCycles(env.clk, 100)
        await self.wr("SCRUB_CTRL", INTERVAL << 16)
        if not status & 1 << KEY_BIT:
            self.error(f"key walk: SCRUB_STATUS 0x{status:08x}: PASS not set within {bound} "
                       f"cycles")
            return 0
        return status

    async def body(self):
        env = self.env
        rng = env.rng
        name = self.get_type_name()
        await self.start()
        self.start_keys()
        await self.wr("SCRUB_CTRL", INTERVAL << 16)
        await self.clear_all()
        # Not slot 0, so that the failing word's address {slot, word} is never 0.
        slot = rng.randrange(1, env.cfg.num_keys)
        key = self.random_key(64)
        bit0 = rng.randrange(KEY_DATA_BITS)
        bit1 = rng.choice([b for b in range(KEY_DATA_BITS) if b != bit0])
        reg = await self.arm_ram(rm.RAS_SRC_KEY, [bit0, bit1], on_read=False)
        self.expect("key load", await self.load(slot, key, ALL_MODES), 0)
        if not await self.wait_done(reg, max_polls=100, step=50):
            self.error(f"{reg}: DONE not set, the injection was not applied")
            await self.disarm(reg)
            return
        await self.wr(reg, 1 << 3)

        # The walk: report, counters, cause, log.
        status = await self._walk_pass()
        await ClockCycles(env.clk, LOG_SETTLE_CYCLES)
        if status & 1 << (FIXED_LSB + KEY_BIT):
            self.error(f"SCRUB_STATUS 0x{status:08x}: FIXED set for an uncorrectable word")
        cnt = await self.rd("CNT_KEY")
        uncorr = cnt >> 16
        if cnt & 0xFFFF or uncorr < 1:
            self.error(f"CNT_KEY 0x{cnt:08x} after the walk: expected CORR 0 and UNCORR at "
                       f"least 1")
        cause = await self.rd("RAS_CAUSE")
        if not cause & rm.CAUSE["SCRUB_UNCORR"] or cause & rm.CAUSE["UNCORR"]:
            self.error(f"RAS_CAUSE 0x{cause:03x} after the walk: expected SCRUB_UNCORR and not "
                       f"UNCORR")
        overflow = bool(await self.rd("ERRLOG_STATUS") & 1 << 10)
        log = await self.read_log()
        words = {slot << KEY_WORD_BITS | w for w in range(1 << KEY_WORD_BITS)}
        found = {r.err.addr for r, _ in log}
        bad = [r.err.describe() for r, _ in log
               if (r.err.src, r.err.cls, r.err.job_valid) != (rm.RAS_SRC_KEY,
                                                               rm.RAS_CLASS_UNCORR, False)
               or r.err.addr not in words]
        if bad or len(found) != 1 or (not overflow and len(log) != uncorr):
            self.error(f"log after the walk {[r.err.describe() for r, _ in log]}: expected "
                       f"{uncorr} KEY UNCORR records with job_valid 0, all naming one word of "
                       f"slot {slot}")
        word = found.pop() if len(found) == 1 else None
        await self.wr("RAS_CAUSE", rm.CAUSE_ALL)

        # The next user of the word.
        q = rng.randrange(env.cfg.num_queues)
        desc = self.mac_desc(qm.MODE_SHA512, slot, rng.randint(0, 300), 0)
        exp = (await self.submit(q, [desc]))[0]
        exp.status = qm.ST_ECC_KEY
        exp.out_bytes = 0
        exp.output = b""
        exp.write_range = None
        exp.irq = True
        records = []
        env.driver.record_listeners.append(
            lambda qq, rec, cycle: records.append(rec) if qq == q else None)
        await env.driver.wait_all()
        await ClockCycles(env.clk, LOG_SETTLE_CYCLES)
        mine = [r for r in records if r.sq_index == exp.sq_index]
        if len(mine) == 1:
            f = mine[0].detail
            fields = (f >> 27, (f >> 24) & 7, (f >> 18) & 1, (f >> 19) & 7)
            want = (rm.RAS_SRC_KEY, rm.RAS_CLASS_UNCORR, 1, q)
            if fields != want:
                self.error(f"{mine[0].describe()}: detail fields (src, class, job_valid, queue) "
                           f"{fields}, expected {want}")
            self.check_detail_addr(mine[0], word, words, slot)
        else:
            self.error(f"q={q} sq_index={exp.sq_index}: {len(mine)} records")
        cnt2 = await self.rd("CNT_KEY")
        if cnt2 != cnt + (1 << 16):
            self.error(f"CNT_KEY 0x{cnt:08x} -> 0x{cnt2:08x} after the fetch, expected one more "
                       f"UNCORR")
        cause = await self.rd("RAS_CAUSE")
        if not cause & rm.CAUSE["UNCORR"]:
            self.error(f"RAS_CAUSE 0x{cause:03x} after the fetch: UNCORR not set")
        log = await self.read_log()
        got = [(r.err.src, r.err.cls, r.err.job_valid, r.err.queue, r.err.addr, r.sq_index)
               for r, _ in log]
        want = [(rm.RAS_SRC_KEY, rm.RAS_CLASS_UNCORR, True, q, a, exp.sq_index)
                for a in ({word} if word is not None else words)]
        if len(got) != 1 or got[0] not in want:
            self.error(f"log after the fetch {got}, expected one of {want}")

        # A new load writes every word.
        self.expect("key load again", await self.load(slot, key, ALL_MODES), 0)
        jobs = [self.mac_desc(qm.MODE_SHA512, slot, rng.randint(0, 300), 0),
                self.mac_desc(qm.MODE_KMAC256, slot, rng.randint(0, 300), 64)]
        await self.submit(q, jobs)
        await env.driver.wait_all()
        self.expect_eq("CNT_KEY after the reload and MAC jobs", await self.rd("CNT_KEY"), cnt2)
        await env.driver.check_and_clear_irqs()
        self.report(f"{name} ({env.cfg.name}): slot {slot}, bits {bit0} and {bit1}, word "
                    f"{word}, {uncorr} scrub UNCORR counts; {env.cpl_sb.summary()}")
