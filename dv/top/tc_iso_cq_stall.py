"""Queue isolation: a completion ring that software does not drain stops only its own queue.

Programming guide, "Errors, isolation and recovery", "Completion ring slots": a descriptor is
handed on only with a completion slot reserved for its record, and nothing is handed on while
the slots written and not consumed plus those reserved are 2^CQ_LOG2 - 1; completions never
wait for software.

Queue 0 gets a completion ring of 4 entries (3 usable) and more descriptors than that, and
software stops consuming its records (CQ_HEAD stays at 0). Every other queue runs random
traffic at the same time and must complete all of it while queue 0 is stalled. Queue 0 must
show exactly 3 records, must stay busy and not halted, and its SQ_HEAD must have advanced by
exactly 3 (no descriptor handed on without a slot). Then software drains queue 0 again and
every descriptor of it completes. Two rounds, the second with the other queues' jobs started
before queue 0's.
"""

import cocotb
from cocotb.triggers import ClockCycles

import hce_queue_model as qm
from hce_test_base import HceBaseTest
from hce_tb_regs import HceRegs

CQ_LOG2 = 2
STALLED_JOBS = 7


class HceIsoCqStallTest(HceBaseTest):
    """An undrained completion ring on queue 0 while the other queues complete."""

    max_cycles = 42_000

    async def _round(self, number):
        env = self.env
        cfg = env.cfg
        drv = env.driver
        model = env.model
        name = self.get_type_name()
        ring = drv.rings[0]
        # Software stops consuming queue 0's records: CQ_HEAD stays where it is.
        ring.head_task.cancel()
        ring.head_task = None
        seen = len([r for r in drv.records if r[1] == 0])
        head_before = await env.csr.qread(0, HceRegs.SQ_HEAD)
        others = {q: [env.gen.random_hash_job(qm.HASH_MODES, max_len=1500) for _ in range(6)]
                  for q in range(1, cfg.num_queues)}
        stalled = [env.gen.random_hash_job(qm.HASH_MODES, max_len=600)
                   for _ in range(STALLED_JOBS)]
        if number == 0:
            await drv.submit(0, stalled)
        tasks = [cocotb.start_soon(drv.submit(q, d)) for q, d in others.items()]
        if number == 1:
            await ClockCycles(env.clk, 200)
            await drv.submit(0, stalled)
        for task in tasks:
            await task
        for _ in range(4000):
            if all(not model.queues[q].outstanding for q in range(1, cfg.num_queues)):
                break
            await ClockCycles(env.clk, 50)
        else:
            raise AssertionError(f"{name}: the other queues did not complete while queue 0's "
                                 f"completion ring was full: {drv.outstanding_text()}")
        await ClockCycles(env.clk, 2000)
        usable = (1 << CQ_LOG2) - 1
        got = len([r for r in drv.records if r[1] == 0]) - seen
        head = await env.csr.qread(0, HceRegs.SQ_HEAD)
        qstatus = await env.csr.qread(0, HceRegs.QSTATUS)
        handed = (head - head_before) % model.queues[0].sq_size
        if got != usable or handed != usable:
            drv.errors.append(f"{name}: round {number}: queue 0 with {usable} usable completion "
                              f"slots and none consumed: {got} records, SQ_HEAD advanced by "
                              f"{handed}; expected {usable} and {usable}")
        if not qstatus & HceRegs.QSTATUS_BUSY or qstatus & HceRegs.QSTATUS_HALTED:
            drv.errors.append(f"{name}: round {number}: queue 0 QSTATUS 0x{qstatus:08x} while "
                              f"stalled: expected BUSY and not HALTED")
        await env.csr.qwrite(0, HceRegs.CQ_HEAD, ring.consumed % ring.cq_size)
        ring.head_task = cocotb.start_soon(drv._head_updater(0, ring))
        await drv.wait_all()
        self.report(f"{name} ({cfg.name}): round {number}: queue 0 stalled with {got} records "
                    f"while queues 1 to {cfg.num_queues - 1} completed, then drained")

    async def body(self):
        env = self.env
        cfg = env.cfg
        env.set_latency(read=(0, 10), write=(0, 10))
        env.set_backpressure(0.1)
        await env.driver.init_global()
        await env.driver.setup_queue(0, sq_log2=4, cq_log2=CQ_LOG2)
        for q in range(1, cfg.num_queues):
            await env.driver.setup_queue(q, sq_log2=4, cq_log2=3)
        for number in range(2):
            await self._round(number)
        await env.driver.check_and_clear_irqs()
        self.report(f"{self.get_type_name()} ({cfg.name}): {env.cpl_sb.summary()}")
