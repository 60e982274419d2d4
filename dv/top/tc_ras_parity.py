"""State-bank lane parity injection at the top level (INJ_PAR, group BANK), under traffic.

Cases from the reference model's plan: kinds PAR_INJ_CHECK, PAR_INJ_DATA and PAR_INJ_TWO of the
BANK group (the bank keeps one parity bit per lane, so each gives a detected lane; TWO flips two
lanes). INJ_PAR[c] of each core in turn is armed with a random lane (and a second one for TWO);
DONE is set once the core has applied every flip, at a round of a job, so the register is
polled while the jobs run. SHA3-256 jobs (every lane of the bank in use) are
submitted, one per core at a time, until one ends ST_STATE_PARITY (the dispatcher decides which
core a job gets, so the job that meets the armed core is not known beforehand; every such job
may fail).
Acceptance (RAS unit microarchitecture, "Acceptance per injection"): exactly one job ends
ST_STATE_PARITY with no output and the detail {BANK, PARITY, core, queue, job_valid, the lowest
failing lane}; PAR_CNT counts one; one log record names BANK and the core; RAS_CAUSE.PARITY is
set; every other job, on every queue, ends ST_OK with its output; ERR_CAUSE.RAS is set
(RAS_CAUSE_EN enables PARITY out of reset). The other groups, whose records' detail the specification gives as their own
source, run in the independent parity group (tc_indep_parity_inject).
"""

import cocotb
from cocotb.triggers import ClockCycles

import hce_queue_model as qm
import hce_ras_model as rm
from hce_ras_test_base import HceRasTestBase, LOG_SETTLE_CYCLES

BANK_LANES = 25
ERR_CAUSE = 0x030  # CSR periphery specification, "Error causes"
ERR_CAUSE_RAS = 1 << 2
MAX_TRIES = 12


class HceRasParityTest(HceRasTestBase):
    """BANK parity CHECK, DATA and TWO on each core, with traffic on every queue."""

    max_cycles = 23_000

    async def _case(self, case):
        env = self.env
        name = case.name()
        await self.clear_all()
        await env.csr.write(ERR_CAUSE, ERR_CAUSE_RAS)
        records = []
        env.driver.record_listeners.append(lambda q, rec, cyc: records.append((q, rec)))
        lane = env.rng.randrange(BANK_LANES)
        lane1 = (lane + env.rng.randint(1, BANK_LANES - 1)) % BANK_LANES
        reg = await self.arm_parity(case.core, rm.PAR_GRP_BANK, case.par_kind, lane,
                                    bit=env.rng.randrange(64), word1=lane1)
        traffic = {q: [env.gen.random_hash_job(qm.HASH_MODES, max_len=800) for _ in range(2)]
                   for q in range(env.cfg.num_queues)}
        hit = None
        for n in range(MAX_TRIES):
            # One job per core at once, so that the armed core gets one whichever core the
            # dispatcher picks first.
            exps = []
            for k in range(env.cfg.num_cores):
                q = (n + k) % env.cfg.num_queues
                exp = (await self.submit(q, [self.quiet_job(qm.MODE_SHA3_256)]))[0]
                exp.alt_status = (qm.ST_STATE_PARITY,)
                exps.append((q, exp))
            for q, exp in exps:
                while exp.sq_index in env.model.queues[q].outstanding:
                    await ClockCycles(env.clk, 50)
            bad = [(qq, r) for qq, r in records if r.status != qm.ST_OK]
            if bad:
                hit = bad[0]
                break
        # The core applies the flips at a round of the armed core's job.
        if not await self.wait_done(reg, max_polls=20):
            self.error(f"{name}: {reg} DONE never set")
            await self.disarm(reg)
        for q, descs in traffic.items():
            cocotb.start_soon(self.submit(q, descs))
        await ClockCycles(env.clk, 10)
        await env.driver.wait_all()
        await ClockCycles(env.clk, LOG_SETTLE_CYCLES)
        bad = [(qq, r) for qq, r in records if r.status != qm.ST_OK]
        if hit is None or len(bad) != 1:
            self.error(f"{name}: records with an error {[(q, r.describe()) for q, r in bad]}, "
                       f"expected one ST_STATE_PARITY within {MAX_TRIES} jobs")
        else:
            q, rec = hit
            if rec.status != qm.ST_STATE_PARITY:
                self.error(f"{name}: {rec.describe()}: expected ST_STATE_PARITY")
            # The address is the lowest failing lane (core microarchitecture, "Parity"): both
            # lanes of PAR_INJ_TWO flip in the same round.
            first = min(lane, lane1) if case.par_kind == rm.PAR_INJ_TWO else lane
            want = rm.ErrWord(rm.RAS_SRC_BANK, rm.RAS_CLASS_PARITY, case.core, q, True,
                              rm.parity_addr(rm.PAR_GRP_BANK, first, 0))
            self.expect_eq(f"{name}: detail", rec.detail, want.pack())
        par = await self.rd("PAR_CNT")
        self.expect_eq(f"{name}: PAR_CNT", par, 1)
        log = await self.read_log()
        if len(log) != 1 or (log[0][0].err.src, log[0][0].err.cls, log[0][0].err.core) != \
                (rm.RAS_SRC_BANK, rm.RAS_CLASS_PARITY, case.core):
            self.error(f"{name}: log {[r.err.describe() for r, _ in log]}, expected one BANK "
                       f"PARITY record of core {case.core}")
        cause = await self.rd("RAS_CAUSE")
        if not cause & rm.CAUSE["PARITY"]:
            self.error(f"{name}: RAS_CAUSE 0x{cause:03x}: PARITY not set")
        err_cause = await env.csr.read(ERR_CAUSE)
        if not err_cause & ERR_CAUSE_RAS:
            self.error(f"{name}: ERR_CAUSE 0x{err_cause:02x}: RAS not set")
        await env.csr.write(ERR_CAUSE, ERR_CAUSE_RAS)
        self.case_done(name)

    async def body(self):
        env = self.env
        cfg = env.cfg
        await self.start()
        cases = []
        for n, kind in enumerate((rm.PAR_INJ_CHECK, rm.PAR_INJ_DATA, rm.PAR_INJ_TWO)):
            cases.append(rm.InjectionCase(rm.RAS_SRC_BANK, par_kind=kind,
                                          core=n % cfg.num_cores))
        for case in cases:
            await self._case(case)
        await env.driver.check_and_clear_irqs()
        self.report(f"{self.get_type_name()} ({cfg.name}): {len(cases)} cases "
                    f"({', '.join(c.name() for c in cases)}); {env.cpl_sb.summary()}")
