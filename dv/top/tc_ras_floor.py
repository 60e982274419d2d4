"""The injection cases of the reference model's plan for the context store and the node stack
(INJ_CTX, INJ_STACK, one and two bits, write and read). The key store's cases run in the
independent RAS injection test (tc_indep_ras_inject, with keyed jobs), the core's parity groups
in tc_ras_parity (bank) and tc_indep_parity_inject (every group and kind).

Each case arms its injector and runs SHA-256 and SHA3-256 jobs on every queue; a context store
write case also runs one OP_INIT session part on queue 0 (its commit writes the slot), and a
read case is taken by the next read of the RAM, a scrub read included: for a context store
read case the scrubbers run at the smallest interval (16 cycles), so that the case does not
wait for a pass at the reset rate (DONE is polled for up to 10,000 aclk cycles, longer than
the interval loaded at the previous scrub grant), and are set back to the reset value after
it. The case passes when DONE is set (the injection was applied). A case whose
RAM never takes the command (the node stack, not in this release) fails the test, which lists
the cases: the group is an expected failure in test_top.py with that reason. Every job must
still end ST_OK.
"""

from cocotb.triggers import ClockCycles

import hce_queue_model as qm
import hce_ras_model as rm
from hce_ras_test_base import HceRasTestBase

FLOOR_RAMS = (rm.RAS_SRC_CTX, rm.RAS_SRC_STACK)  # the RAMs whose cases run here
SCRUB_ENABLE_ALL = 0xF        # SCRUB_CTRL.ENABLE: every scrubbed RAM
SCRUB_FAST_INTERVAL = 16      # SCRUB_CTRL.INTERVAL: the smallest interval


class HceRasFloorTest(HceRasTestBase):
    """Arms the context store's and node stack's injectors and reports the cases never
    applied."""

    max_cycles = 150_000
    ctx_slots_used = 0

    async def _try(self, name, reg, case):
        env = self.env
        jobs = {q: [self.quiet_job(qm.MODE_SHA256), self.quiet_job(qm.MODE_SHA3_256)]
                for q in range(env.cfg.num_queues)}
        scrub_fast = case.src == rm.RAS_SRC_CTX and case.on_read
        if scrub_fast:
            await self.wr("SCRUB_CTRL", SCRUB_ENABLE_ALL | SCRUB_FAST_INTERVAL << 16)
        if case.src == rm.RAS_SRC_CTX and not case.on_read:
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
            await self.wr("SCRUB_CTRL", rm.reg_reset(next(f for n, _, f in rm.RAS_REGS
                                                          if n == "SCRUB_CTRL")))
        if applied:
            self.case_done(name)
        else:
            await self.disarm(reg)
        return applied

    async def body(self):
        env = self.env
        cfg = env.cfg
        await self.start()
        missing = []
        for case in rm.injection_plan(cfg):
            if case.src in FLOOR_RAMS:
                reg = await self.arm_ram(case.src, [1, 2][:case.flips], case.on_read)
            else:
                continue
            if not await self._try(case.name(), reg, case):
                missing.append(case.name())
        self.report(f"{self.get_type_name()} ({cfg.name}): {len(missing)} cases never applied: "
                    f"{', '.join(missing)}")
        if missing:
            raise AssertionError(f"{len(missing)} injection cases never applied (their RAM "
                                 f"never took the command): {', '.join(missing)}")
