"""Reset under traffic, then a clean run.

Long jobs run on every queue with backpressure; in the middle of the traffic both resets are
asserted (first both at once, the second time eclk's reset a few cycles before aclk's, released
in the other order). After each reset the design must come up idle with its registers at their
reset values and no interrupt, and must not write anything more for the jobs it lost (the
memory model reports any write outside a permitted buffer). The last phase is a clean run on
fresh rings, checked in full.
"""

import cocotb
from cocotb.triggers import ClockCycles, Timer

import hce_queue_model as qm
from hce_test_base import HceBaseTest
from hce_tb_regs import HceRegs


class HceResetTrafficTest(HceBaseTest):
    """Both resets in the middle of traffic."""

    max_cycles = 49_000

    async def _start_traffic(self):
        env = self.env
        env.set_latency(read=(0, 30), write=(0, 30))
        env.set_backpressure(0.2)
        await self.setup_queues(sq_log2=3, cq_log2=3)
        tasks = []
        for q in range(env.cfg.num_queues):
            descs = [env.gen.random_hash_job(qm.HASH_MODES, max_len=8192) for _ in range(5)]
            tasks.append(cocotb.start_soon(env.driver.submit(q, descs)))
        return tasks

    async def _reset_in_traffic(self, staggered):
        env = self.env
        dut = env.dut
        drv = env.driver
        tasks = await self._start_traffic()
        await ClockCycles(env.clk, env.rng.randint(1500, 4000))
        for task in tasks:
            task.cancel()
        drv.stop_head_updates()
        # No CSR transaction may be cut by the reset: the agent would lose its response.
        await env.csr.master.wait()
        await Timer(env.rng.randint(1, 1999), unit="ps")
        if staggered:
            dut.erst_ni.value = 0
            await ClockCycles(dut.eclk_i, 3)
        dut.arst_ni.value = 0
        dut.erst_ni.value = 0
        # From here on the design has forgotten every ring and job: any further write is stray.
        drv.forget()
        await env.reset(cycles=12, eclk_first=not staggered)
        env.model.__init__(env.cfg, env.mem, env.mem.fault, env.model.supported_opcodes)
        await self._check_reset_state()

    async def _check_reset_state(self):
        env = self.env
        name = self.get_type_name()
        errs = env.driver.errors
        await ClockCycles(env.clk, 50)
        status = await env.csr.read(HceRegs.STATUS)
        if status != HceRegs.STATUS_IDLE:
            errs.append(f"{name}: STATUS 0x{status:08x} after reset, expected IDLE only")
        irq = await env.csr.read(HceRegs.IRQ_STATUS)
        if irq or int(env.dut.irq_cq_o.value) or int(env.dut.irq_err_o.value):
            errs.append(f"{name}: interrupt state after reset: IRQ_STATUS 0x{irq:x}")
        for q in range(env.cfg.num_queues):
            for reg, rname in ((HceRegs.SQ_HEAD, "SQ_HEAD"), (HceRegs.CQ_TAIL, "CQ_TAIL"),
                               (HceRegs.SQ_TAIL, "SQ_TAIL"), (HceRegs.QSTATUS, "QSTATUS"),
                               (HceRegs.QCTRL, "QCTRL")):
                value = await env.csr.qread(q, reg)
                if value:
                    errs.append(f"{name}: q={q} {rname} 0x{value:x} after reset, expected 0")

    async def body(self):
        env = self.env
        await self._reset_in_traffic(staggered=False)
        await self._reset_in_traffic(staggered=True)
        env.set_latency(read=(0, 10), write=(0, 10))
        env.set_backpressure(0.1)
        await self.setup_queues(sq_log2=3, cq_log2=3)
        jobs = {q: [env.gen.random_hash_job(qm.HASH_MODES, max_len=3000) for _ in range(4)]
                for q in range(env.cfg.num_queues)}
        await self.run_traffic(jobs)
        await env.driver.check_and_clear_irqs()
        self.report(f"{self.get_type_name()} ({env.cfg.name}): clean run "
                    f"{env.cpl_sb.summary()}")
