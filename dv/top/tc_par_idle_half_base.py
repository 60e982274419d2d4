"""Base of the chaining-register parity tests whose injection names the half of one job lane.

RAS unit microarchitecture ("Injection", Parity: the injection is applied at the next write of
the chosen word in that core, and BIT picks the 32-bit half, bit 5 of BIT, for PAR_INJ_CHECK
too; "Parity of the core's registers": each half of a chaining word belongs to one job lane in
dual-lane SHA-224/256, and an error confined to one half ends only that lane's job; "Acceptance
per injection": the job on that core ends ST_STATE_PARITY, one lane for a half; "Error word and
record"; "Registers") and the core microarchitecture ("Chaining update": loads are per half, a
half whose job lane is not running neither adds nor moves). So an injection into the half of a
lane is taken by a write that lane reads, and ends the job of that lane: a flip stored into a
half that no job reads, and lost when the lane's own pass loads it again, is the fault these
tests look for.

The helpers arm INJ_PAR with GROUP CHAIN and KIND PAR_INJ_CHECK and judge the outcome of one
injection: the failing job's record (ST_STATE_PARITY, no output, the detail word), its error
log record, PAR_CNT, RAS_CAUSE.PARITY, ERR_CAUSE.RAS and the injection register (DONE 1 and ARM
0 once applied; ARM 1 and DONE 0 while no write of the chosen half has been used).

CHAIN error word address (RAS unit microarchitecture, "Error sources"): word 0 to 7, bit 4 the
upper half. H0..H3 are held in one four-word shift register and H4..H7 in another (core
microarchitecture, "Chaining update"), checked at the head word of each at every update step
and at every word of an offered state. Which of the four words of its register a flipped word
is reported as depends on where the check finds it, which the specification does not pin
down; the tests require the half bit, a word of the injected word's register (0 to 3 or 4 to
7), and no other address bit.
"""

from cocotb.triggers import ClockCycles

import hce_queue_model as qm
import hce_ras_model as rm
from hce_ras_test_base import INJ_ARM, INJ_DONE, LOG_SETTLE_CYCLES, HceRasTestBase
from tc_chain_base import HceSeqTestBase
from tc_indep_ras_base import word_fields
from tc_ras_parity import ERR_CAUSE, ERR_CAUSE_RAS

# The chaining registers: eight words, one parity bit per 32-bit half; address bit 4 names
# the upper half (RAS unit microarchitecture, "Error sources").
CHAIN_WORDS = 8
CHAIN_WORDS_PER_REG = 4
CHAIN_HALF_ADDR_BIT = 4
HALF_BITS = 32
LANE_MASK = 1                   # a lane's bit in the pairing monitor's block-start mask
CASE_IDLE_CYCLES = 20_000       # the longest wait for a record before a case is a hang


class HceParIdleHalfBase(HceSeqTestBase, HceRasTestBase):
    """CHAIN PAR_INJ_CHECK injections into one half and the checks of their outcome. A
    subclass gives injections() and run_case()."""

    async def seq_body(self):
        env = self.env
        await self.prepare(latency=(0, 20), ring_log2=3)
        await self.scrub_off()
        for word, bit in self.injections(env.rng):
            await self.run_case(word, bit)
        await env.driver.check_and_clear_irqs()
        self.report(f"{self.get_type_name()} ({env.cfg.name}): {env.cpl_sb.summary()}, "
                    f"{env.digest_sb.checked} digests checked")

    def injections(self, rng):
        """[(WORD0, BIT)] of the cases, in the order they run."""
        raise NotImplementedError

    async def run_case(self, word, bit):
        raise NotImplementedError

    async def start_case(self):
        """Counters, log, RAS_CAUSE, ERR_CAUSE.RAS and IRQ_STATUS cleared before a case."""
        await self.clear_all()
        await self.env.csr.write(ERR_CAUSE, ERR_CAUSE_RAS)

    async def arm_chain(self, core, word, bit):
        """Arm INJ_PAR[core]: GROUP CHAIN, KIND PAR_INJ_CHECK, WORD0 word, BIT bit."""
        return await self.arm_parity(core, rm.PAR_GRP_CHAIN, rm.PAR_INJ_CHECK, word, bit=bit)

    def expect_parity(self, exp):
        """The job must end ST_STATE_PARITY with no output (RAS unit microarchitecture,
        "Effect"): any byte written to its output buffer is a stray write."""
        exp.status = qm.ST_STATE_PARITY
        exp.out_bytes = 0
        exp.output = b""
        exp.irq = True
        self.env.mem.revoke_write(("dst", exp.queue, exp.sq_index))

    def record_of(self, exp, first):
        """The completion record of exp among the driver's records from index `first`."""
        for _, q, rec in self.env.driver.records[first:]:
            if q == exp.queue and rec.sq_index == exp.sq_index:
                return rec
        return None

    async def inj_value(self, core):
        return await self.rd(f"INJ_PAR[{core}]")

    async def disarm_all(self):
        for core in range(self.env.cfg.num_cores):
            await self.disarm(f"INJ_PAR[{core}]")

    async def check_parity_end(self, what, exp, rec, core, word, half):
        """exp's job ended by the injection into (word, half) of core: its record, one log
        record with the same error word and its sq_index, PAR_CNT 1, RAS_CAUSE.PARITY,
        ERR_CAUSE.RAS, INJ_PAR[core] DONE 1 and ARM 0."""
        await ClockCycles(self.env.clk, LOG_SETTLE_CYCLES)
        inj = await self.inj_value(core)
        if rec is None:
            self.error(f"{what}: no completion record of q{exp.queue}[{exp.sq_index}]")
            return
        if rec.status != qm.ST_STATE_PARITY or rec.out_bytes != 0:
            self.error(f"{what}: q{exp.queue}[{exp.sq_index}] ended "
                       f"{qm.STATUS_NAMES.get(rec.status, hex(rec.status))} with out_bytes "
                       f"{rec.out_bytes} and detail 0x{rec.detail:08x}, expected "
                       f"ST_STATE_PARITY with no output; INJ_PAR[{core}] reads 0x{inj:08x}"
                       + (" (DONE 1, ARM 0: the flip was applied and no job read it)"
                          if inj & INJ_DONE and not inj & INJ_ARM else ""))
        f = word_fields(rec.detail)
        addr = f["addr"]
        addr_ok = (addr >> CHAIN_HALF_ADDR_BIT) == half and \
            (addr & (CHAIN_WORDS - 1)) // CHAIN_WORDS_PER_REG == word // CHAIN_WORDS_PER_REG \
            and not addr & (1 << 3)
        if rec.status == qm.ST_STATE_PARITY and (
                f["src"] != rm.RAS_SRC_CHAIN or f["cls"] != rm.RAS_CLASS_PARITY or
                f["core"] != core or not f["job_valid"] or f["queue"] != exp.queue or
                not addr_ok or (rec.detail >> 22) & 3):
            self.error(f"{what}: detail 0x{rec.detail:08x} ({f}); expected source CHAIN "
                       f"({rm.RAS_SRC_CHAIN}), class PARITY, core {core}, job_valid, queue "
                       f"{exp.queue}, address bit 4 = {half} and a word of the register of "
                       f"word {word}")
        log = await self.read_log()
        mine = [r for r, _ in log if r.err.pack() == rec.detail and r.sq_index == rec.sq_index]
        if rec.status == qm.ST_STATE_PARITY and (len(mine) != 1 or len(log) != 1):
            self.error(f"{what}: error log {[(r.err.describe(), r.sq_index) for r, _ in log]}; "
                       f"expected one record with word 0 0x{rec.detail:08x} and sq_index "
                       f"{rec.sq_index}")
        par = await self.rd("PAR_CNT")
        cause = await self.rd("RAS_CAUSE")
        err_cause = await self.env.csr.read(ERR_CAUSE)
        if par != 1 or not cause & rm.CAUSE["PARITY"] or not err_cause & ERR_CAUSE_RAS:
            self.error(f"{what}: PAR_CNT {par}, RAS_CAUSE 0x{cause:03x}, ERR_CAUSE "
                       f"0x{err_cause:02x}, error log records {len(log)}; expected PAR_CNT 1, "
                       f"RAS_CAUSE.PARITY, ERR_CAUSE.RAS and one record")
        if not inj & INJ_DONE or inj & INJ_ARM:
            self.error(f"{what}: INJ_PAR[{core}] 0x{inj:08x}: expected DONE 1 and ARM 0")
        return inj

    async def check_still_armed(self, what, core, value):
        """No write of the chosen half was used: INJ_PAR[core] reads its armed value (ARM 1,
        DONE 0), no log record, PAR_CNT 0, RAS_CAUSE.PARITY clear."""
        inj = await self.inj_value(core)
        par = await self.rd("PAR_CNT")
        cause = await self.rd("RAS_CAUSE")
        log = await self.read_log()
        if inj != value or par or cause & rm.CAUSE["PARITY"] or log:
            self.error(f"{what}: INJ_PAR[{core}] 0x{inj:08x} (armed 0x{value:08x}), PAR_CNT "
                       f"{par}, RAS_CAUSE 0x{cause:03x}, error log "
                       f"{[r.err.describe() for r, _ in log]}; no job ended ST_STATE_PARITY, so "
                       f"the injection must still be armed with nothing counted or logged"
                       + (" (DONE 1: the flip was applied and lost)" if inj & INJ_DONE else ""))

    def lane_blocks(self, since, core, lane):
        """SHA-224/256 block starts of core that included `lane`, since a monitor mark."""
        return sum(1 for _, mask in self.mon.starts[core][since[2][core]:]
                   if mask >> lane & LANE_MASK)

    @staticmethod
    def half_of(bit):
        return bit // HALF_BITS
