"""The injection cases of the reference model's plan for the context store and the node stack
(INJ_CTX, INJ_STACK, one and two bits, write and read). The key store's cases run in the
independent RAS injection test (tc_indep_ras_inject, with keyed jobs), the core's parity groups
in tc_ras_parity (bank) and tc_indep_parity_inject (every group and kind).

Each case arms its injector and runs SHA-256 and SHA3-256 jobs on every queue.

* Context store: a write case also runs one OP_INIT session part on queue 0 (its commit writes
  the slot), and a read case is taken by the next read of the RAM, a scrub read included: for
  a read case the scrubbers run at the smallest interval (16 cycles), so that the case does not
  wait for a pass at the reset rate (DONE is polled for up to 10,000 aclk cycles, longer than
  the interval loaded at the previous scrub grant), and are set back to the reset value after
  it. Every job must end ST_OK.
* Node stack: only a tree job's node pushes and pops take the command (RAS unit
  microarchitecture, "Where the next access is"; sequencer microarchitecture, "Node stack":
  never the scrubber's accesses), so queue 0 also runs one SHA-256 tree job of 16 to 64 leaves
  (no spill) with every scrubber off (SCRUB_CTRL.ENABLE 0) and alone among the tree jobs. The
  acceptance is the model's expect() ("Acceptance per injection"): a write case flips the
  first word pushed and a read case the first word popped, and every pushed node is popped, so
  the job reads the word. One bit: the tree job ends ST_OK with the model's root, CNT_STACK
  counts one CORR and no UNCORR, no log record (LOG_CORR 0). Two bits: the tree job ends
  ST_ECC_STACK with no output, its detail names the node stack, class UNCORR, its queue and
  job_valid, CNT_STACK counts one UNCORR and no CORR, one log record names the same error and
  the job's sq_index, RAS_CAUSE.UNCORR is set; every other job ends ST_OK.

The case passes when DONE is set (the injection was applied) and its checks hold; a case whose
RAM never takes the command fails the test, which lists the cases.
"""

from dataclasses import replace

from cocotb.triggers import ClockCycles

import hce_queue_model as qm
import hce_ras_model as rm
from hce_ras_test_base import LOG_SETTLE_CYCLES, HceRasTestBase
from hce_tb_regs import HceRegs

FLOOR_RAMS = (rm.RAS_SRC_CTX, rm.RAS_SRC_STACK)  # the RAMs whose cases run here
SCRUB_ENABLE_ALL = 0xF        # SCRUB_CTRL.ENABLE: every scrubbed RAM
SCRUB_FAST_INTERVAL = 16      # SCRUB_CTRL.INTERVAL: the smallest interval
TREE_LEAVES = (16, 64)        # a tree job that pushes and pops and needs no spill
TREE_N = (16, 32)             # node bytes of the SHA-256 tree job


class HceRasFloorTest(HceRasTestBase):
    """Arms the context store's and node stack's injectors, checks each case's acceptance and
    reports the cases never applied."""

    max_cycles = 150_000
    ctx_slots_used = 0

    def _scrub_reset(self):
        return rm.reg_reset(next(f for n, _, f in rm.RAS_REGS if n == "SCRUB_CTRL"))

    def _tree_job(self):
        env = self.env
        rng = env.rng
        return env.gen.random_tree_job(qm.MODE_SHA256, rng.randint(*TREE_LEAVES), cfg=env.cfg,
                                       n=rng.choice(TREE_N))

    async def _stack_case(self, name, case):
        """Arm INJ_STACK, run the tree job with traffic, check the model's acceptance."""
        env = self.env
        drv = env.driver
        exp_case = rm.expect(case, env.cfg, False)
        # Every walk off: no scrub read reaches the injected word before the tree job's pop.
        await self.wr("SCRUB_CTRL", self._scrub_reset() & ~SCRUB_ENABLE_ALL)
        await ClockCycles(env.clk, LOG_SETTLE_CYCLES)
        # A context store case's word may have been found by a scrub read since (an event
        # with no job, which sets RAS_CAUSE and IRQ_STATUS.ERR and which this test does not
        # predict): those two are cleared unchecked here, and checked exactly for this case.
        await self.wr("RAS_CAUSE", rm.CAUSE_ALL)
        await env.csr.write(HceRegs.IRQ_STATUS, HceRegs.IRQ_ERR)
        await self.clear_all()
        before = await self.rd("CNT_STACK")
        records = []

        def listener(q, rec, cycle):
            records.append((q, rec))

        drv.record_listeners.append(listener)
        reg = await self.arm_ram(case.src, [1, 2][:case.flips], case.on_read)
        exp = drv.write_descriptor(0, self._tree_job())
        HceRasTestBase.submitted += 1
        if exp_case.failed_jobs:
            env.mem.revoke_write(("dst", 0, exp.sq_index))
            exp.status = exp_case.status
            exp.out_bytes = 0
            exp.output = b""
            exp.irq = True
        await drv.doorbell(0)
        for q in range(env.cfg.num_queues):
            await self.submit(q, [self.quiet_job(qm.MODE_SHA256),
                                  self.quiet_job(qm.MODE_SHA3_256)])
        await drv.wait_all()
        drv.record_listeners.remove(listener)
        await ClockCycles(env.clk, LOG_SETTLE_CYCLES)
        applied = await self.wait_done(reg, max_polls=4)
        await self.wr("SCRUB_CTRL", self._scrub_reset())
        if not applied:
            await self.disarm(reg)
            return False
        after = await self.rd("CNT_STACK")
        d_corr = (after & 0xFFFF) - (before & 0xFFFF)
        d_uncorr = (after >> 16) - (before >> 16)
        want_corr = 1 if case.flips == 1 else 0
        if (d_corr, d_uncorr) != (want_corr, exp_case.uncorr):
            self.error(f"{name}: CNT_STACK counted {d_corr} corrected and {d_uncorr} "
                       f"uncorrectable, expected {want_corr} and {exp_case.uncorr}")
        failed = [(q, r.sq_index, r.status) for q, r in records if r.status != qm.ST_OK]
        want_fail = [(0, exp.sq_index, exp_case.status)] if exp_case.failed_jobs else []
        if failed != want_fail:
            self.error(f"{name}: failed records {failed}, expected {want_fail}")
        # The detail and the log record name the node stack of any core and the failing
        # stack word (any word of the RAM: the address is not compared).
        wants = [rm.ErrWord(rm.RAS_SRC_STACK, rm.RAS_CLASS_UNCORR, core, 0, True, 0)
                 for core in range(env.cfg.num_cores)]
        for q, rec in records:
            if q == 0 and rec.sq_index == exp.sq_index and exp_case.failed_jobs:
                got = rm.ErrWord.unpack(rec.detail)
                if replace(got, addr=0) not in wants:
                    self.error(f"{name}: detail of the tree job's record {got.describe()}, "
                               f"expected STACK UNCORR of queue 0 with job_valid")
        log = await self.read_log()
        if len(log) != exp_case.log_records:
            self.error(f"{name}: {len(log)} log records, expected {exp_case.log_records}: "
                       f"{[r.err.describe() for r, _ in log]}")
        for rec, uncorr in log:
            err = rec.err
            if uncorr or replace(err, addr=0) not in wants or rec.sq_index != exp.sq_index:
                self.error(f"{name}: log record {err.describe()} sq_index {rec.sq_index}, "
                           f"expected STACK UNCORR of q0[{exp.sq_index}] with job_valid")
        cause = await self.rd("RAS_CAUSE")
        if exp_case.cause and not cause & exp_case.cause:
            self.error(f"{name}: RAS_CAUSE 0x{cause:03x}, expected bit 0x{exp_case.cause:x}")
        if not exp_case.cause and cause:
            self.error(f"{name}: RAS_CAUSE 0x{cause:03x} after a corrected error, expected 0")
        await env.driver.check_and_clear_irqs()
        return True

    async def _ctx_case(self, name, reg, case):
        env = self.env
        jobs = {q: [self.quiet_job(qm.MODE_SHA256), self.quiet_job(qm.MODE_SHA3_256)]
                for q in range(env.cfg.num_queues)}
        scrub_fast = case.on_read
        if scrub_fast:
            await self.wr("SCRUB_CTRL", SCRUB_ENABLE_ALL | SCRUB_FAST_INTERVAL << 16)
        else:
            # A fresh slot per case: an OP_INIT on a slot already open is not what is tested.
            slot = self.ctx_slots_used % env.cfg.num_ctx
            self.ctx_slots_used += 1
            jobs[0].append(env.gen.session_part(qm.OP_INIT, qm.MODE_SHA256, slot,
                                                env.rng.randbytes(env.rng.randint(0, 200)), 0,
                                                0, 0, b"", b""))
        for q, descs in jobs.items():
            await self.submit(q, descs)
        await env.driver.wait_all()
        await ClockCycles(env.clk, 100)
        # A scrub read may wait for the interval loaded at the previous grant (up to the reset
        # value, 4,096 eclk cycles) before the smallest interval takes effect.
        applied = await self.wait_done(reg, max_polls=200 if scrub_fast else 4)
        if scrub_fast:
            await self.wr("SCRUB_CTRL", self._scrub_reset())
        if not applied:
            await self.disarm(reg)
        return applied

    async def body(self):
        env = self.env
        cfg = env.cfg
        await self.start()
        missing = []
        for case in rm.injection_plan(cfg):
            if case.src not in FLOOR_RAMS:
                continue
            if case.src == rm.RAS_SRC_STACK:
                applied = await self._stack_case(case.name(), case)
            else:
                reg = await self.arm_ram(case.src, [1, 2][:case.flips], case.on_read)
                applied = await self._ctx_case(case.name(), reg, case)
            if applied:
                self.case_done(case.name())
            else:
                missing.append(case.name())
        self.report(f"{self.get_type_name()} ({cfg.name}): {len(missing)} cases never applied"
                    f"{': ' + ', '.join(missing) if missing else ''}; {env.cpl_sb.summary()}")
        if missing:
            raise AssertionError(f"{len(missing)} injection cases never applied (their RAM "
                                 f"never took the command): {', '.join(missing)}")
