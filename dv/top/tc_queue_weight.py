"""WEIGHT written while two busy queues share the weighted round robin.

Register reference, QUEUE[n].CTRL.WEIGHT: read-write, with no rule against writing it while
the queue is enabled; the common cells document (hce_arb_wrr) counts each dispatch against
the weight given with it, with the descriptors the queue has already taken in its turn. Queues
0 and 1 have 64-entry rings and WEIGHT 200; each round queues 40 descriptors on each (OP_NOP
and SHA-256 jobs of 0 to 40 bytes), with one SQ_TAIL write per queue. After 4 to 8 of queue
0's records, while its turn is likely still running (queue 1 waiting), QUEUE[0].CTRL is
written with ENABLE 1 and WEIGHT 2 or 3, at or below the descriptors it has taken; after 1
to 4 more of its records the weight is raised to 200 again. Six rounds. Every record is
checked by the completion scoreboard and every digest against hashlib (digest scoreboard);
the bound checkers, hce_arb_chk on the queue arbiter among them, run throughout. Cycle
watchdog: max_cycles.
"""

from cocotb.triggers import Event, First

import hce_queue_model as qm
from hce_tb_clock import HceClockCycles
from hce_tb_regs import HceRegs
from hce_test_base import HceBaseTest

ROUNDS = 6
JOBS = 40
HIGH = 200
WAIT_CYCLES = 20_000  # a wait for queue 0's next record longer than this is a hang


class HceQueueWeightTest(HceBaseTest):
    """Queue 0's WEIGHT lowered and raised during its turn, queue 1 busy."""

    max_cycles = 150_000

    async def body(self):
        env = self.env
        cfg = env.cfg
        drv = env.driver
        rng = env.rng
        await self.setup_queues(queues=(0, 1), sq_log2=6, cq_log2=6, weight=HIGH)
        seen = {0: 0}
        arrived = Event()

        def on_record(q, rec, cycle):
            if q == 0:
                seen[0] += 1
                arrived.set()

        async def records_of_q0(count):
            while seen[0] < count:
                arrived.clear()
                before = seen[0]
                await First(arrived.wait(), HceClockCycles(env.clk, WAIT_CYCLES))
                if seen[0] == before:
                    raise AssertionError(f"no record of queue 0 for {WAIT_CYCLES} aclk cycles "
                                         f"({seen[0]} of {count}); outstanding: "
                                         f"{drv.outstanding_text()}")

        drv.record_listeners.append(on_record)
        writes = []
        for _ in range(ROUNDS):
            for q in (0, 1):
                descs = [qm.HceDescriptor(opcode=qm.OP_NOP, mode=0, tag=env.gen.tag())
                         if rng.random() < 0.25 else
                         env.gen.hash_job(qm.MODE_SHA256, rng.randint(0, 40))
                         for _ in range(JOBS)]
                for desc in descs:
                    drv.write_descriptor(q, desc)
            start = seen[0]
            await drv.doorbell(0)
            await drv.doorbell(1)
            after = rng.randint(4, 8)
            await records_of_q0(start + after)
            low = rng.choice((2, 3))
            await env.csr.qwrite(0, HceRegs.QCTRL, HceRegs.qctrl_value(True, False, low))
            more = rng.randint(1, 4)
            await records_of_q0(start + after + more)
            await env.csr.qwrite(0, HceRegs.QCTRL, HceRegs.qctrl_value(True, False, HIGH))
            writes.append(f"{after}:{low}/{after + more}:{HIGH}")
            await drv.wait_all()
        drv.record_listeners.remove(on_record)
        self.report(f"{self.get_type_name()} ({cfg.name}): {ROUNDS} rounds of {JOBS} "
                    f"descriptors on queues 0 and 1; queue 0's WEIGHT written after its "
                    f"records (record:weight) {', '.join(writes)}; {env.cpl_sb.summary()}")
