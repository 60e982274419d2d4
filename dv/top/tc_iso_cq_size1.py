"""Queue isolation: a completion ring at its reset size stops only its own queue.

Programming guide, "Completion ring slots": a ring at its reset size (CQ_LOG2 = 0, one entry)
holds no record, so its queue hands on nothing and stops alone; "Setting a queue up again": a
SIZE write to a disabled, idle queue restarts its completion ring.

Queue 0 is enabled with its SQ_BASE and CQ_BASE set but SIZE left with CQ_LOG2 = 0, and gets
descriptors; the other queues run random traffic and must all complete, while queue 0 shows no
record and its SQ_HEAD stays at 0. Then queue 0 is disabled, found idle, given a completion
ring of 8 entries by a SIZE write, enabled again, and every one of its descriptors completes.
"""

from cocotb.triggers import ClockCycles

import hce_queue_model as qm
from hce_test_base import HceBaseTest
from hce_tb_regs import HceRegs

SQ_LOG2 = 4
CQ_LOG2 = 3


class HceIsoCqSize1Test(HceBaseTest):
    """A completion ring of one entry on queue 0 while the other queues complete."""

    max_cycles = 23_000

    async def body(self):
        env = self.env
        cfg = env.cfg
        drv = env.driver
        model = env.model
        name = self.get_type_name()
        env.set_latency(read=(0, 10), write=(0, 10))
        await drv.init_global()
        for q in range(cfg.num_queues):
            await drv.setup_queue(q, sq_log2=SQ_LOG2, cq_log2=CQ_LOG2)
        # Queue 0: the driver's rings stay as set up, but SIZE says one completion entry.
        await env.csr.qwrite(0, HceRegs.QCTRL, 0)
        await env.csr.qwrite(0, HceRegs.SIZE, HceRegs.size_value(SQ_LOG2, 0))
        await env.csr.qwrite(0, HceRegs.QCTRL, HceRegs.qctrl_value(True))
        stalled = [env.gen.random_hash_job(qm.HASH_MODES, max_len=800) for _ in range(5)]
        await drv.submit(0, stalled)
        others = {q: [env.gen.random_hash_job(qm.HASH_MODES, max_len=1500) for _ in range(6)]
                  for q in range(1, cfg.num_queues)}
        await self.run_traffic_until(others)
        await ClockCycles(env.clk, 2000)
        got = len([r for r in drv.records if r[1] == 0])
        head = await env.csr.qread(0, HceRegs.SQ_HEAD)
        if got or head:
            drv.errors.append(f"{name}: queue 0 with a one-entry completion ring: {got} records, "
                              f"SQ_HEAD {head}; expected none and 0")
        # Set queue 0 up again: disable, wait for idle, SIZE with a real completion ring.
        await env.csr.qwrite(0, HceRegs.QCTRL, 0)
        for _ in range(200):
            qstatus = await env.csr.qread(0, HceRegs.QSTATUS)
            if not qstatus & HceRegs.QSTATUS_BUSY:
                break
            await ClockCycles(env.clk, 20)
        else:
            raise AssertionError(f"{name}: queue 0 still busy after its disable "
                                 f"(QSTATUS 0x{qstatus:08x})")
        await env.csr.qwrite(0, HceRegs.SIZE, HceRegs.size_value(SQ_LOG2, CQ_LOG2))
        await env.csr.qwrite(0, HceRegs.QCTRL, HceRegs.qctrl_value(True))
        await drv.wait_all()
        if len([r for r in drv.records if r[1] == 0]) != len(stalled):
            drv.errors.append(f"{name}: queue 0 did not complete its {len(stalled)} descriptors "
                              f"after its completion ring was set up")
        if model.queues[0].outstanding:
            drv.errors.append(f"{name}: queue 0 outstanding: {drv.outstanding_text()}")
        await drv.check_and_clear_irqs()
        self.report(f"{name} ({cfg.name}): queue 0 held {len(stalled)} descriptors with a "
                    f"one-entry completion ring while the others completed; "
                    f"{env.cpl_sb.summary()}")

    async def run_traffic_until(self, jobs):
        """Submit jobs and wait until every queue in jobs has no descriptor outstanding."""
        env = self.env
        for q, descs in jobs.items():
            await env.driver.submit(q, descs)
        for _ in range(4000):
            if all(not env.model.queues[q].outstanding for q in jobs):
                return
            await ClockCycles(env.clk, 50)
        raise AssertionError(f"{self.get_type_name()}: the other queues did not complete: "
                             f"{env.driver.outstanding_text()}")
