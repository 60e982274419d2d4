"""Base of the single-domain reset tests: one clock domain's reset alone, under traffic.

The integration guide lets the two resets be asserted and released in any order and says a
job in flight is lost when either is asserted. A test derived from this class asserts one
reset while the other domain keeps running (`domain` names which; each runs in a simulation of
its own, so that a checker that stops one does not hide the other):

* aclk reset alone (eclk keeps running, its engines in the middle of jobs): the bus side
  forgets every ring and job. The design must come up idle with its registers at their reset
  values and no interrupt, write nothing more for the lost jobs (the memory model reports any
  write outside a permitted buffer), and then run a clean round of traffic on fresh rings,
  checked in full: nothing of the jobs the engines held may reach the new jobs' outputs.
* eclk reset alone (the bus side keeps its rings and goes on consuming records): the
  programming guide ("Reset of one domain alone") says every job in flight in an engine ends
  with ST_ABORTED and no output, and descriptors not yet sent to an engine run after the
  reset. Every descriptor submitted must get exactly one record, with ST_ABORTED or ST_OK (an
  ST_OK one with the right output), no write may land outside a permitted buffer, STATUS must
  show idle, and a clean round must then pass in full without another reset.

Random initial state: the simulation starts from Verilator's random reset values, seeded from
the test's seed (the runner passes it to both); power-on holds both resets with the clocks
running, as the integration guide requires.
"""

from cocotb.triggers import ClockCycles, FallingEdge, Timer

import hce_queue_model as qm
from tc_reset_traffic import HceResetTrafficTest
from hce_tb_regs import HceRegs

QUIET_CYCLES = 20_000


class HceDomainResetTest(HceResetTrafficTest):
    """One domain's reset alone under traffic (domain: "aclk" or "eclk")."""

    max_cycles = 32_000
    domain = None

    async def _stop_submitting(self, tasks):
        env = self.env
        for task in tasks:
            task.cancel()
        # No CSR transaction may be cut by a reset of the bus side.
        await env.csr.master.wait()
        await Timer(env.rng.randint(1, 1999), unit="ps")

    async def _aclk_alone(self):
        env = self.env
        dut = env.dut
        tasks = await self._start_traffic()
        await ClockCycles(env.clk, env.rng.randint(1500, 4000))
        env.driver.stop_head_updates()
        await self._stop_submitting(tasks)
        dut.arst_ni.value = 0
        env.driver.forget()
        await ClockCycles(env.clk, 12)
        await FallingEdge(env.clk)
        dut.arst_ni.value = 1
        await ClockCycles(env.clk, 8)
        env.model.__init__(env.cfg, env.mem, env.mem.fault, env.model.supported_opcodes)
        await self._check_reset_state()
        await self._clean_round("after the aclk reset alone")

    async def _eclk_alone(self):
        env = self.env
        dut = env.dut
        drv = env.driver
        name = self.get_type_name()
        tasks = await self._start_traffic()
        await ClockCycles(env.clk, env.rng.randint(1500, 4000))
        await self._stop_submitting(tasks)
        # Descriptors written by a cancelled submitter get their doorbell: all are submitted.
        for q in range(env.cfg.num_queues):
            await drv.doorbell(q)
        at_reset = 0
        for st in env.model.queues:
            for exp in st.outstanding.values():
                # A job the reset found in an engine ends ST_ABORTED (programming model,
                # "Reset of one domain alone"); any other ends as predicted.
                exp.alt_status = (qm.ST_ABORTED,)
                at_reset += 1
        statuses = {}
        drv.record_listeners.append(
            lambda q, rec, cycle: statuses.__setitem__(rec.status,
                                                       statuses.get(rec.status, 0) + 1))
        dut.erst_ni.value = 0
        await ClockCycles(dut.eclk_i, 12)
        await FallingEdge(dut.eclk_i)
        dut.erst_ni.value = 1
        # Every submitted descriptor gets exactly one record (the completion scoreboard and
        # the bound checker fail on a second one): a job the reset ended with ST_ABORTED,
        # every other one with its own result.
        await drv.wait_all(max_idle=QUIET_CYCLES)
        for status, count in statuses.items():
            if status not in (qm.ST_OK, qm.ST_ABORTED):
                drv.errors.append(f"{name}: {count} records with status "
                                  f"{qm.STATUS_NAMES.get(status, hex(status))} after the eclk "
                                  f"reset alone; expected ST_OK or ST_ABORTED")
        status = 0
        for _ in range(100):
            status = await env.csr.read(HceRegs.STATUS)
            if status & HceRegs.STATUS_IDLE:
                break
            await ClockCycles(env.clk, 20)
        if not status & HceRegs.STATUS_IDLE:
            drv.errors.append(f"{name}: STATUS 0x{status:08x} does not show idle after every "
                              f"record of the eclk reset alone")
        aborted = statuses.get(qm.ST_ABORTED, 0)
        self.report(f"{name} ({env.cfg.name}): eclk reset alone: {at_reset} jobs "
                    f"outstanding, {aborted} ended with ST_ABORTED, every one with one record, "
                    f"STATUS 0x{status:08x}")
        await env.driver.check_and_clear_irqs()
        # The block works afterwards without another reset.
        await self._clean_round("after the eclk reset alone, without another reset")

    async def _clean_round(self, when):
        env = self.env
        env.set_latency(read=(0, 10), write=(0, 10), write_resp=(0, 10))
        env.set_backpressure(0.1)
        await self.setup_queues(sq_log2=3, cq_log2=3)
        jobs = {q: [env.gen.random_hash_job(qm.HASH_MODES, max_len=3000) for _ in range(4)]
                for q in range(env.cfg.num_queues)}
        before = env.cpl_sb.records
        await self.run_traffic(jobs)
        await env.driver.check_and_clear_irqs()
        self.report(f"{self.get_type_name()} ({env.cfg.name}): clean round {when}: "
                    f"{env.cpl_sb.records - before} records")

    async def body(self):
        if self.domain == "aclk":
            await self._aclk_alone()
        else:
            await self._eclk_alone()
        self.report(f"{self.get_type_name()} ({self.env.cfg.name}): {self.env.cpl_sb.summary()}")
