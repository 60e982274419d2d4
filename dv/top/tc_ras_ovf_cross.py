"""Engine-side error reports dropped at a full crossing are counted in ERRLOG_STATUS.OVF_COUNT.

Written from the RAS unit microarchitecture ("Event crossings", "Event intake", "Error log",
"Scrubbing", "Injection", "Error word and record", "Registers") and the key store
microarchitecture ("Scrubbing and errors"), not from the RTL. Datacenter-RoT only (its 16 key
slots; Secure-boot's two cannot fill the crossing). The group runs aclk 256 times slower than
eclk (hce_tb_clock.GROUP_CLOCKS: eclk at its rated 400 MHz, aclk at 1.5625 MHz), which the
integration guide allows ("Clocks and resets": any ratio, each clock at most at its rated
frequency). The key store's reports cross to aclk through a report register and an
asynchronous FIFO of depth 4, which aclk drains at one report per aclk cycle at most, while
the key walk reads one word per INTERVAL = 16 eclk cycles.

Each round, with every walk off: INJ_KEY armed for one random codeword bit (of 72) on the next
write, then a LOAD of a key slot over the key port takes it (DONE set, ARM 0), for each of the
16 slots in a random order: one single-bit word per slot, N = 16 reports to come, none made
yet (CNT_KEY unchanged, ERRLOG_STATUS 0). RAS_CTRL.LOG_CORR is 1, so corrected words are
logged. Then the key walk alone runs at INTERVAL 16 until SCRUB_STATUS.PASS of the key store
has been seen three times (cleared after each), so that it made at least one whole pass and
another after it, and is turned off. The scrubber reports each single-bit word once (CORR),
writes it back corrected (SCRUB_STATUS.FIXED) and the next pass finds it clean: exactly N
reports, however many passes ran. A pass over the D = 128 words takes at most D x INTERVAL =
2,048 eclk cycles, 8 aclk cycles, so the N reports come within about 9 aclk cycles, in which
the crossing passes its 5 entries and at most about 9 more: some reports find it full, and
each of those is dropped and counted in OVF_COUNT ("Event crossings"; "Event intake": a logged
event dropped at a full FIFO counts there). The test expects:

* OVF_COUNT + LEVEL = N (every report logged or counted), LEVEL < N (the round forced a drop:
  one that forced none cannot show the count, and fails), OVERFLOW set with a non-zero
  OVF_COUNT ("an event was dropped"), VALID with a non-zero LEVEL;
* the records: each KEY CORR with job_valid 0, core 0, queue 0 and sq_index 0, naming a word
  {slot, word} of a planted slot, no slot twice, in the walk's order (addresses increasing but
  for one wrap of the walk) with increasing sequence numbers;
* round 1: once every record is popped, ERRLOG_STATUS keeps OVERFLOW and OVF_COUNT, and writing
  1 to OVERFLOW clears both (ERRLOG_STATUS 0); round 2: the same count, the first record's
  sequence number after round 1's last, then RAS_CTRL.LOG_CLEAR empties the log and clears
  OVERFLOW and OVF_COUNT (ERRLOG_STATUS 0, and still 0 a while later);
* round 3, with RAS_CTRL.LOG_CORR = 0 and RAS_CAUSE cleared: the same planting and walk, whose
  reports find the crossing full as in rounds 1 and 2, but no CORR event is logged ("Event
  intake": every class but CORR, and CORR only while LOG_CORR is 1), so none of the dropped
  ones counts either ("Error log", Write; the register table: OVF_COUNT counts events dropped
  from the log): ERRLOG_STATUS 0 (no record, VALID, OVERFLOW and OVF_COUNT 0) and
  RAS_CAUSE.LOG_OVF 0 after the walk, and ERRLOG_STATUS still 0 a while later.

CNT_KEY (which sees every event, "Event crossings") is printed, not checked; RAS_CAUSE is
printed in rounds 1 and 2 and its LOG_OVF bit checked in round 3.
Not covered: OVF_COUNT's saturation at 65,535 (the densest planting gives one report per 128
eclk cycles, so 65,535 drops take more than 8.4 million eclk cycles, hours in this bench), and
the node stacks' per-core port registers (their reports need tree jobs, which need aclk).
"""

import hce_ras_model as rm
from hce_key_test_base import HceKeyTestBase
from hce_ras_test_base import (CTRL_CNT_CLEAR, CTRL_LOG_CLEAR, CTRL_LOG_CORR,
                               ERR_WORD_RESERVED, INJ_ARM, INJ_BIT0_LSB, INJ_DONE, LOG_OVERFLOW,
                               LOG_VALID, HceRasTestBase)
from hce_tb_clock import ACLK_PERIOD_PS, ECLK_PERIOD_PS, HceClockCycles, HceTbClock

INTERVAL = 16              # SCRUB_CTRL.INTERVAL, the smallest (1 to 15 count as 16)
INTERVAL_LSB = 16
KEY_BIT = 2                # SCRUB_CTRL.ENABLE, SCRUB_STATUS.PASS and FIXED bit of the key store
FIXED_LSB = 16
KEY_WORD_BITS = 3          # key store address {slot, word}, eight words a slot
KEY_CODE_W = 72            # key store codeword: 64 data bits and 8 check bits
LEVEL_MASK = 0x3F
OVF_LSB = 16
ALL_MODES = 0x3F | (0xF << 16) | (0xFF << 24)
ECLK_PER_ACLK = ACLK_PERIOD_PS / ECLK_PERIOD_PS
# aclk cycles for the reports in the crossing and the event FIFOs to reach the log once the
# walk is off: five crossing entries at one per aclk cycle, the synchronizers, the intake and
# the arbiter, with a wide margin.
SETTLE_CYCLES = 16
PASSES = 3
# Reads of INJ_KEY after the load's done report before DONE must be set (the done pulse
# crosses in 2 to 3 aclk cycles, less than one CSR read).
DONE_POLLS = 4
# Reads of ERRLOG_STATUS, 4 cycles apart, for VALID after a pop.
VALID_POLLS = 4


class HceRasOvfCrossTest(HceRasTestBase, HceKeyTestBase):
    """Key store scrub reports beyond the crossing's room: OVF_COUNT + records = reports."""

    max_cycles = 1_600

    def _pass_cycles(self):
        """aclk cycles of one pass over the key store at INTERVAL (its bound, rounded up)."""
        words = self.env.cfg.num_keys << KEY_WORD_BITS
        return int(words * INTERVAL / ECLK_PER_ACLK) + 1

    async def _plant(self, slots):
        """One single-bit word in each slot: INJ_KEY armed on the next write (DONE cleared in
        the same write), the slot's LOAD takes it. Returns the number of words planted (DONE
        seen with ARM clear)."""
        rng = self.env.rng
        planted = 0
        for slot in slots:
            pos = rng.randrange(KEY_CODE_W)
            await self.wr("INJ_KEY", INJ_ARM | INJ_DONE | pos << INJ_BIT0_LSB)
            self.expect(f"key load of slot {slot}",
                        await self.load(slot, self.random_key(), ALL_MODES), 0)
            value = 0
            for _ in range(DONE_POLLS):
                value = await self.rd("INJ_KEY")
                if value & INJ_DONE:
                    break
            if not value & INJ_DONE or value & INJ_ARM:
                self.error(f"INJ_KEY 0x{value:08x} after the load of slot {slot}: expected DONE "
                           f"and ARM clear (the injection applied)")
                await self.disarm("INJ_KEY")
                continue
            planted += 1
        await self.wr("INJ_KEY", INJ_DONE)
        return planted

    async def _walk(self):
        """The key walk alone until PASS has been seen PASSES times (cleared after each);
        returns SCRUB_STATUS read before the last clear (0 if a PASS never came)."""
        env = self.env
        await self.wr("SCRUB_STATUS", 0xF << FIXED_LSB | 0xF)
        await self.wr("SCRUB_CTRL", INTERVAL << INTERVAL_LSB | 1 << KEY_BIT)
        # Each wait allows two passes and the crossing of ENABLE and of PASS.
        bound = 2 * self._pass_cycles() + 16
        status = 0
        for n in range(PASSES):
            start = HceTbClock.cycle()
            while True:
                status = await self.rd("SCRUB_STATUS")
                if status & 1 << KEY_BIT:
                    break
                if HceTbClock.cycle() - start > bound:
                    await self.wr("SCRUB_CTRL", INTERVAL << INTERVAL_LSB)
                    self.error(f"key walk: PASS {n + 1} of {PASSES} not set within {bound} "
                               f"aclk cycles (SCRUB_STATUS 0x{status:08x})")
                    return 0
            await self.wr("SCRUB_STATUS", 1 << KEY_BIT)
        await self.wr("SCRUB_CTRL", INTERVAL << INTERVAL_LSB)
        await HceClockCycles(env.clk, SETTLE_CYCLES)
        return status

    async def _pop_records(self, level):
        """Pop `level` records: [LogRecord] from HEAD0 and HEAD1 once VALID is set (the next
        record is in the head register three cycles after a pop). The time stamp is not read,
        to spend fewer of this group's slow aclk cycles."""
        out = []
        for _ in range(level):
            status = 0
            for _ in range(VALID_POLLS):
                status = await self.rd("ERRLOG_STATUS")
                if status & LOG_VALID:
                    break
                await HceClockCycles(self.env.clk, 4)
            if not status & LOG_VALID:
                self.error(f"ERRLOG_STATUS 0x{status:08x} after {len(out)} of {level} records "
                           f"popped: VALID not set")
                break
            w0 = await self.rd("ERRLOG_HEAD0")
            w1 = await self.rd("ERRLOG_HEAD1")
            await self.wr("ERRLOG_POP", 1)
            if w0 & ERR_WORD_RESERVED:
                self.error(f"log record word 0 0x{w0:08x}: reserved bits 23:22 set")
                w0 &= ~ERR_WORD_RESERVED
            out.append(rm.LogRecord.from_words(w0, w1, 0))
        return out

    def _check_records(self, log, slots, what):
        """Field, slot and order checks of the records of one round."""
        words = {slot << KEY_WORD_BITS | w for slot in slots for w in range(1 << KEY_WORD_BITS)}
        want = (rm.RAS_SRC_KEY, rm.RAS_CLASS_CORR, False, 0, 0, 0)
        bad = [r.err.describe() for r in log
               if (r.err.src, r.err.cls, r.err.job_valid, r.err.core, r.err.queue,
                   r.sq_index) != want or r.err.addr not in words]
        if bad:
            self.error(f"{what}: records {bad} are not KEY CORR scrub records (job_valid 0, "
                       f"core 0, queue 0, sq_index 0) of a word of the planted slots")
        addrs = [r.err.addr for r in log]
        seen_slots = [a >> KEY_WORD_BITS for a in addrs]
        if len(set(seen_slots)) != len(seen_slots):
            self.error(f"{what}: two records name one slot (addresses "
                       f"{[hex(a) for a in addrs]}): a planted word was reported twice")
        # The walk steps through the addresses in order and wraps once at most in a round.
        descents = sum(1 for a, b in zip(addrs, addrs[1:]) if b <= a)
        if descents > 1 or (descents == 1 and addrs[-1] >= addrs[0]):
            self.error(f"{what}: record addresses {[hex(a) for a in addrs]} are not in the "
                       f"walk's order")
        seqs = [r.seq for r in log]
        if any((b - a) & rm.RAS_SEQ_MASK == 0 or (b - a) & rm.RAS_SEQ_MASK > len(slots)
               for a, b in zip(seqs, seqs[1:])):
            self.error(f"{what}: sequence numbers {seqs} do not increase in log order")

    async def _round(self, n, slots):
        """Plant, walk, and check OVF_COUNT + LEVEL = reports; returns (status, reports)."""
        name = f"round {n}"
        cnt_before = await self.rd("CNT_KEY")
        planted = await self._plant(slots)
        self.expect_eq(f"{name}: CNT_KEY after planting (no word read yet)",
                       await self.rd("CNT_KEY"), cnt_before)
        self.expect_eq(f"{name}: ERRLOG_STATUS after planting", await self.rd("ERRLOG_STATUS"),
                       0)
        walk = await self._walk()
        if walk and not walk & 1 << (FIXED_LSB + KEY_BIT):
            self.error(f"{name}: SCRUB_STATUS 0x{walk:08x}: FIXED of the key store not set "
                       f"after the walk corrected {planted} words")
        status = await self.rd("ERRLOG_STATUS")
        level = status & LEVEL_MASK
        ovf = status >> OVF_LSB
        cnt = await self.rd("CNT_KEY")
        cause = await self.rd("RAS_CAUSE")
        self.report(f"round {n}: {planted} reports made; ERRLOG_STATUS 0x{status:08x} (LEVEL "
                    f"{level}, OVF_COUNT {ovf}); CNT_KEY 0x{cnt:08x}; RAS_CAUSE 0x{cause:03x}")
        want_ovf = min(max(planted - level, 0), rm.RAS_CNT_MAX)
        if level + ovf != planted:
            self.error(f"{name}: ERRLOG_STATUS 0x{status:08x} at aclk cycle {HceTbClock.cycle()}"
                       f": OVF_COUNT {ovf} + LEVEL {level} = {ovf + level}, expected the "
                       f"{planted} reports made (OVF_COUNT {want_ovf}): "
                       f"{planted - level - ovf} reports neither logged nor counted")
        if level >= planted:
            self.error(f"{name}: all {planted} reports logged (LEVEL {level}): the round "
                       f"forced no drop, so it cannot show the count")
        if ovf and not status & LOG_OVERFLOW:
            self.error(f"{name}: ERRLOG_STATUS 0x{status:08x}: OVF_COUNT {ovf} with OVERFLOW "
                       f"clear")
        if level and not status & LOG_VALID:
            self.error(f"{name}: ERRLOG_STATUS 0x{status:08x}: LEVEL {level} with VALID "
                       f"clear")
        return status, planted

    async def _round_unlogged(self, n, slots):
        """LOG_CORR = 0: plant and walk as in _round; no report is logged, so none counts in
        OVF_COUNT and LOG_OVF stays clear (rounds 1 and 2 showed that this walk fills the
        crossing). Returns the reports made."""
        name = f"round {n} (LOG_CORR 0)"
        await self.wr("RAS_CTRL", 0)
        await self.wr("RAS_CAUSE", rm.CAUSE_ALL)
        cause = await self.rd("RAS_CAUSE")
        if cause & rm.CAUSE["LOG_OVF"]:
            self.error(f"{name}: RAS_CAUSE 0x{cause:03x} before the round: LOG_OVF not cleared")
        cnt_before = await self.rd("CNT_KEY")
        planted = await self._plant(slots)
        self.expect_eq(f"{name}: CNT_KEY after planting (no word read yet)",
                       await self.rd("CNT_KEY"), cnt_before)
        self.expect_eq(f"{name}: ERRLOG_STATUS after planting", await self.rd("ERRLOG_STATUS"),
                       0)
        walk = await self._walk()
        if walk and not walk & 1 << (FIXED_LSB + KEY_BIT):
            self.error(f"{name}: SCRUB_STATUS 0x{walk:08x}: FIXED of the key store not set "
                       f"after the walk corrected {planted} words")
        status = await self.rd("ERRLOG_STATUS")
        cnt = await self.rd("CNT_KEY")
        cause = await self.rd("RAS_CAUSE")
        self.report(f"{name}: {planted} reports made; ERRLOG_STATUS 0x{status:08x} (LEVEL "
                    f"{status & LEVEL_MASK}, OVF_COUNT {status >> OVF_LSB}); CNT_KEY "
                    f"0x{cnt:08x}; RAS_CAUSE 0x{cause:03x}")
        if status != 0:
            overflow = int(bool(status & LOG_OVERFLOW))
            self.error(f"{name}: ERRLOG_STATUS 0x{status:08x} at aclk cycle "
                       f"{HceTbClock.cycle()} (LEVEL {status & LEVEL_MASK}, OVERFLOW "
                       f"{overflow}, OVF_COUNT {status >> OVF_LSB}): expected 0, no CORR "
                       f"event is logged or counted while LOG_CORR is 0")
        if cause & rm.CAUSE["LOG_OVF"]:
            self.error(f"{name}: RAS_CAUSE 0x{cause:03x}: LOG_OVF set, but no logged event "
                       f"was dropped")
        await HceClockCycles(self.env.clk, SETTLE_CYCLES)
        self.expect_eq(f"{name}: ERRLOG_STATUS a while after the walk",
                       await self.rd("ERRLOG_STATUS"), 0)
        return planted

    async def body(self):
        env = self.env
        name = self.get_type_name()
        self.listen()
        self.start_keys()
        # Every walk off (the reset value runs them all), the smallest interval.
        await self.wr("SCRUB_CTRL", INTERVAL << INTERVAL_LSB)
        await self.wr("RAS_CTRL", CTRL_LOG_CORR | CTRL_CNT_CLEAR | CTRL_LOG_CLEAR)
        slots = list(range(env.cfg.num_keys))

        # Round 1: the records in order, then OVERFLOW written 1 clears OVF_COUNT.
        env.rng.shuffle(slots)
        status, planted = await self._round(1, slots)
        log = await self._pop_records(status & LEVEL_MASK)
        self._check_records(log, slots, "round 1")
        after = await self.rd("ERRLOG_STATUS")
        self.expect_eq("round 1: ERRLOG_STATUS after popping every record", after,
                       status & ~(LEVEL_MASK | LOG_VALID))
        await self.wr("ERRLOG_STATUS", LOG_OVERFLOW)
        self.expect_eq("round 1: ERRLOG_STATUS after writing 1 to OVERFLOW",
                       await self.rd("ERRLOG_STATUS"), 0)
        await HceClockCycles(env.clk, SETTLE_CYCLES)
        self.expect_eq("round 1: ERRLOG_STATUS a while after writing 1 to OVERFLOW",
                       await self.rd("ERRLOG_STATUS"), 0)
        seq_last = log[-1].seq if log else None

        # Round 2: the count again, then LOG_CLEAR clears it with the records.
        env.rng.shuffle(slots)
        status2, planted2 = await self._round(2, slots)
        if seq_last is not None and status2 & LOG_VALID:
            head1 = await self.rd("ERRLOG_HEAD1")
            seq = head1 >> 16
            if not 0 < (seq - seq_last) & rm.RAS_SEQ_MASK <= planted2:
                self.error(f"round 2: first record's seq {seq} after round 1's last {seq_last}: "
                           f"the log's event count does not run on")
        await self.wr("RAS_CTRL", CTRL_LOG_CORR | CTRL_LOG_CLEAR)
        self.expect_eq("round 2: ERRLOG_STATUS after LOG_CLEAR", await self.rd("ERRLOG_STATUS"),
                       0)
        await HceClockCycles(env.clk, SETTLE_CYCLES)
        self.expect_eq("round 2: ERRLOG_STATUS a while after LOG_CLEAR",
                       await self.rd("ERRLOG_STATUS"), 0)

        # Round 3: LOG_CORR 0, so the same drops count nowhere.
        env.rng.shuffle(slots)
        planted3 = await self._round_unlogged(3, slots)
        self.report(f"{name} ({env.cfg.name}): aclk {ACLK_PERIOD_PS} ps, eclk {ECLK_PERIOD_PS} "
                    f"ps; round 1: {planted} reports, {status & LEVEL_MASK} logged, OVF_COUNT "
                    f"{status >> OVF_LSB}; round 2: {planted2} reports, "
                    f"{status2 & LEVEL_MASK} logged, OVF_COUNT {status2 >> OVF_LSB}; round 3 "
                    f"(LOG_CORR 0): {planted3} reports")
