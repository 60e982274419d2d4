"""A chaining-register parity injection into the half of a lane job that joins a running lane.

Written from the RAS unit microarchitecture ("Injection", "Parity of the core's registers",
"Acceptance per injection", "Error word and record", "Registers"), the dispatcher
microarchitecture ("Pick rules": two jobs of one queue pair in submission order, lane 0
first; a lane job goes to a lane empty beside a busy one before an empty core; "Unpairing":
the engine takes a lone header for a lane while the other lane runs a job) and the core
microarchitecture ("Chaining update": loads are per half).

Each case: a long SHA-256 OP_HASH job R (2,560 bytes) runs in one lane of a core with the
other lane empty, INJ_PAR of that core is armed with GROUP CHAIN, KIND PAR_INJ_CHECK and the
other lane's half (BIT 32 for lane 1, BIT 0 for lane 0; WORD0 0, and in a third case a random
word 1 to 7 with a random bit of a random half), and a short SHA-256 OP_HASH job J (0 to 300
bytes) is submitted, which must join the empty lane beside R. R is placed by pairing it with a
one-block SHA-256 job P of the same queue, both written before one doorbell: written first, R
runs in lane 0 and P in lane 1; written second, R runs in lane 1. P ends first, and the
command is armed only once P has its record, so that no write of P's lane comes after it. The
pairing monitor confirms the placement (R paired with P in the expected lane, J in the other
lane of R's core, J's header before R's status); a case whose jobs were placed otherwise fails
as not run.

Acceptance: J ends ST_STATE_PARITY with no output, detail {CHAIN, PARITY, R's core,
job_valid, queue 0, address bit 4 the half, a word of the injected word's register}, one error
log record with that word and J's sq_index, PAR_CNT 1, RAS_CAUSE.PARITY, ERR_CAUSE.RAS, and
INJ_PAR DONE 1 and ARM 0; R (and P) end ST_OK with the hashlib digest. No other core's
injection register is written.
"""

import hce_queue_model as qm
from tc_par_idle_half_base import CASE_IDLE_CYCLES, CHAIN_WORDS, HALF_BITS, HceParIdleHalfBase

RUNNING_BYTES = 2560            # R: 41 blocks, far longer than J's wait to join
SHORT_BYTES = 55                # P: one block
JOIN_BYTES = (0, 300)           # J: one to five blocks
PLACE_CYCLES = 5_000            # the longest wait for a job's engine header
QUEUE = 0


class HceParIdleHalfJoinTest(HceParIdleHalfBase):
    """CHAIN injection into the half of a lane job that joins a running lane."""

    max_cycles = 20_000

    def injections(self, rng):
        return [(0, HALF_BITS), (0, 0), (rng.randint(1, CHAIN_WORDS - 1),
                                         rng.randrange(2 * HALF_BITS))]

    async def run_case(self, word, bit):
        env = self.env
        drv = env.driver
        rng = env.rng
        half = self.half_of(bit)
        what = f"CHAIN word {word} bit {bit}, J joining lane {half}"
        await self.start_case()
        first = len(drv.records)
        since = self.mon.mark()
        # R and the one-block P pair in submission order, lane 0 first: R goes first for a
        # join into lane 1, second for a join into lane 0.
        running_desc = env.gen.hash_job(qm.MODE_SHA256, RUNNING_BYTES)
        short_desc = env.gen.hash_job(qm.MODE_SHA256, SHORT_BYTES)
        if half == 0:
            short = drv.write_descriptor(QUEUE, short_desc)
            running = drv.write_descriptor(QUEUE, running_desc)
        else:
            running = drv.write_descriptor(QUEUE, running_desc)
            short = drv.write_descriptor(QUEUE, short_desc)
        await drv.doorbell(QUEUE)
        await self.wait_for(lambda: self.record_of(short, first) is not None, PLACE_CYCLES,
                            f"{what}: P's record")
        await self.wait_for(lambda: self.mon.header_of(QUEUE, running.sq_index, since)
                            is not None, PLACE_CYCLES, f"{what}: R's engine header")
        hdr_r = self.mon.header_of(QUEUE, running.sq_index, since)
        ended = [s for s in self.mon.statuses[since[1]:]
                 if (s.queue, s.sq_index) == (QUEUE, running.sq_index)]
        partner = self.mon.partner_of(QUEUE, running.sq_index, since)
        if hdr_r.lane != 1 - half or ended or partner is None or \
                (partner.queue, partner.sq_index) != (QUEUE, short.sq_index):
            self.error(f"{what}: not run: R went to core {hdr_r.core} lane {hdr_r.lane}"
                       f"{' and has ended' if ended else ''}, paired with "
                       f"{'no job' if partner is None else partner}, expected it running in "
                       f"lane {1 - half}, paired with P")
            await drv.wait_all(max_idle=CASE_IDLE_CYCLES)
            return
        core = hdr_r.core
        reg = await self.arm_chain(core, word, bit)
        join = drv.write_descriptor(QUEUE, env.gen.hash_job(qm.MODE_SHA256,
                                                            rng.randint(*JOIN_BYTES)))
        self.expect_parity(join)
        await drv.doorbell(QUEUE)
        await drv.wait_all(max_idle=CASE_IDLE_CYCLES)
        hdr_j = self.mon.header_of(QUEUE, join.sq_index, since)
        end_r = [s.cycle for s in self.mon.statuses[since[1]:]
                 if (s.queue, s.sq_index) == (QUEUE, running.sq_index)]
        if hdr_j is None or (hdr_j.core, hdr_j.lane) != (core, half) or not end_r or \
                hdr_j.cycle >= end_r[0]:
            placed = "not seen" if hdr_j is None else \
                f"core {hdr_j.core} lane {hdr_j.lane} at eclk cycle {hdr_j.cycle}"
            self.error(f"{what}: J {placed}, R (core {core} lane {1 - half}) ended at eclk "
                       f"cycles {end_r}: J did not join lane {half} beside the running R")
        await self.check_parity_end(what, join, self.record_of(join, first), core, word, half)
        for exp in (running, short):
            rec = self.record_of(exp, first)
            if rec is None or rec.status != qm.ST_OK:
                self.error(f"{what}: q{exp.queue}[{exp.sq_index}] "
                           f"{'no record' if rec is None else rec.describe()}, expected ST_OK")
        await self.disarm(reg)
        rec_j = self.record_of(join, first)
        self.report(f"{self.get_type_name()}: {what}: core {core}, J "
                    + ("no record" if rec_j is None else
                       qm.STATUS_NAMES.get(rec_j.status, hex(rec_j.status))))
