"""Reset of the engine domain alone under traffic: one record per descriptor, no full reset.

Programming model ("Reset of one domain alone", "Error statuses", "Accounting"). Three times,
while every queue runs random OP_HASH traffic, erst_ni is asserted alone for a random 4 to 40
eclk cycles at a random point. Every job then in an engine must end ST_ABORTED with out_bytes 0
and detail naming source ERESET, class RESET, job_valid, its queue and a core below NumCores;
every other descriptor must end as the queue model predicts (ST_OK with its output), on the
same rings, without a reset of the bus domain. Every descriptor gets exactly one record
(the completion scoreboard fails a duplicate), RAS_CAUSE.ERESET is set when a job was ended,
each such job has an error log record with its detail and sq_index, and a last round
with no reset runs clean. Reports ras_jobs_lost.
"""

from cocotb.triggers import ClockCycles, FallingEdge

import hce_queue_model as qm
import tc_indep_ras_base as rb
from tc_indep_ras_base import HceIndepRasBase

_CLS_RESET = 7


class HceIndepResetEclkTest(HceIndepRasBase):
    """erst_ni alone, three times under traffic."""

    max_cycles = 540_000

    async def body(self):
        env = self.env
        cfg = env.cfg
        rng = env.rng
        dut = env.dut
        self.start()
        await self.setup_queues(sq_log2=5, cq_log2=5)
        aborted = 0
        for rnd in range(4):
            await self.raw_write(rb.RAS_CAUSE, 0x7FF)
            await self.submit_case(5, lambda q: env.gen.random_hash_job(qm.HASH_MODES,
                                                                        max_len=3000),
                                   alt_status=(qm.ST_ABORTED,) if rnd < 3 else ())
            if rnd < 3:
                await ClockCycles(env.clk, rng.randint(50, 3000))
                await FallingEdge(dut.eclk_i)
                dut.erst_ni.value = 0
                await ClockCycles(dut.eclk_i, rng.randint(4, 40))
                await FallingEdge(dut.eclk_i)
                dut.erst_ni.value = 1
            fails = await self.finish_case(False)
            aborted += len(fails)
            log = await self.read_log()
            self.check_failure(f"round {rnd}", fails, (qm.ST_ABORTED,), rb.SRC["ERESET"],
                               _CLS_RESET, counts=(0, 10_000), log=log)
            for q, rec in fails:
                if rb.word_fields(rec.detail)["core"] >= cfg.num_cores:
                    self.error(f"round {rnd}: detail 0x{rec.detail:08x} names no core")
            _, cause = await self.raw_read(rb.RAS_CAUSE)
            if fails and not cause & (1 << 9):
                self.error(f"round {rnd}: RAS_CAUSE 0x{cause:03x}: ERESET not set")
        if aborted == 0:
            self.error("no job was in an engine at any of the three resets")
        lost = self.submitted - self.records_seen
        self.report(f"PERF ras_jobs_lost {lost}")
        self.report(f"PERF indep_eclk_reset_aborted {aborted}")
        if lost:
            self.error(f"{lost} descriptors without a completion record")
        env.driver.err_seen = True
        await env.driver.check_and_clear_irqs()
        self.report(f"{self.get_type_name()} ({cfg.name}): {env.cpl_sb.summary()}")
