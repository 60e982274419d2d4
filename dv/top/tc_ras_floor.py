"""The injection cases of the reference model's plan whose RAM is not built on this version:
the context store and node stack (INJ_CTX, INJ_STACK, one and two bits, write and read). The
key store's cases run in the independent RAS injection test (tc_indep_ras_inject, with keyed
jobs), the core's parity groups in tc_ras_parity (bank) and tc_indep_parity_inject (every
group and kind).

Each case arms its injector and runs SHA-256 and SHA3-256 jobs on every queue; the case passes
when DONE is set (the injection was applied). Until those units take their commands, DONE is
never set and the test fails, listing the cases: the group is an expected failure in
test_top.py with that reason. Every job must still end ST_OK.
"""

from cocotb.triggers import ClockCycles

import hce_queue_model as qm
import hce_ras_model as rm
from hce_ras_test_base import HceRasTestBase

NOT_BUILT_RAMS = (rm.RAS_SRC_CTX, rm.RAS_SRC_STACK)


class HceRasFloorTest(HceRasTestBase):
    """Arms every injector of a unit not built yet and reports the cases never applied."""

    max_cycles = 600_000

    async def _try(self, name, reg):
        env = self.env
        jobs = {q: [self.quiet_job(qm.MODE_SHA256), self.quiet_job(qm.MODE_SHA3_256)]
                for q in range(env.cfg.num_queues)}
        for q, descs in jobs.items():
            await self.submit(q, descs)
        await env.driver.wait_all()
        await ClockCycles(env.clk, 100)
        applied = await self.wait_done(reg, max_polls=4)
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
            if case.src in NOT_BUILT_RAMS:
                reg = await self.arm_ram(case.src, [1, 2][:case.flips], case.on_read)
            else:
                continue
            if not await self._try(case.name(), reg):
                missing.append(case.name())
        self.report(f"{self.get_type_name()} ({cfg.name}): {len(missing)} cases never applied: "
                    f"{', '.join(missing)}")
        if missing:
            raise AssertionError(f"{len(missing)} injection cases never applied (their RAM or "
                                 f"parity register is not built): {', '.join(missing)}")
