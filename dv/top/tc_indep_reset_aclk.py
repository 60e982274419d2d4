"""Reset of the bus domain alone under traffic: every descriptor ends with exactly one record,
its own or its resubmission's.

Programming model ("Reset of one domain alone", "Accounting"). Twice, while every queue runs
random OP_HASH traffic, arst_ni is asserted alone for 12 aclk cycles at a random point while
the engines are in the middle of jobs. Records written before the reset are kept (the
testbench saw their writes); after the reset no job that started before it may write memory or
a record (every permission is revoked, so the memory model fails any such write), the
registers read their reset values (IRQ_STATUS 0, every queue disabled), software sets the
queues up again on fresh rings and resubmits every descriptor that has no record, and each of
those ends as the queue model predicts. Reports ras_jobs_lost: descriptors submitted before a
reset and neither recorded nor resubmitted, plus those resubmitted without a record.
"""

from cocotb.triggers import ClockCycles, FallingEdge, Timer

import hce_queue_model as qm
from hce_tb_regs import HceRegs
from tc_indep_base import HceIndepBase


class HceIndepResetAclkTest(HceIndepBase):
    """arst_ni alone, twice under traffic, with resubmission."""

    max_cycles = 540_000

    async def body(self):
        env = self.env
        cfg = env.cfg
        rng = env.rng
        dut = env.dut
        drv = env.driver
        self.start()
        await self.setup_queues(sq_log2=5, cq_log2=5)
        resubmit = {}
        for rnd in range(2):
            for q in range(cfg.num_queues):
                descs = resubmit.get(q, []) + [env.gen.random_hash_job(qm.HASH_MODES,
                                                                       max_len=3000)
                                               for _ in range(5)]
                await drv.submit(q, descs)
            await ClockCycles(env.clk, rng.randint(200, 3000))
            drv.stop_head_updates()
            await env.csr.master.wait()
            await Timer(rng.randint(1, 1999), unit="ps")
            resubmit = {q: [e.desc for e in sorted(st.outstanding.values(),
                                                    key=lambda e: e.sq_index)]
                        for q, st in enumerate(env.model.queues)}
            dut.arst_ni.value = 0
            drv.forget()
            await ClockCycles(env.clk, 12)
            await FallingEdge(env.clk)
            dut.arst_ni.value = 1
            await ClockCycles(env.clk, 40)
            # The model starts again as after power-on: the plain queue model takes its
            # opcode list, the session and sequence model (a subclass) fixes its own.
            if type(env.model).__init__ is qm.HceQueueModel.__init__:
                env.model.__init__(cfg, env.mem, env.mem.fault, env.model.supported_opcodes,
                                   keys=env.model.keys)
            else:
                env.model.__init__(cfg, env.mem, env.mem.fault, keys=env.model.keys)
            irq = await env.csr.read(HceRegs.IRQ_STATUS)
            qctrl = [await env.csr.qread(q, HceRegs.QCTRL) for q in range(cfg.num_queues)]
            if irq or any(qctrl):
                self.error(f"round {rnd}: after the bus reset IRQ_STATUS 0x{irq:x}, QCTRL "
                           f"{[hex(v) for v in qctrl]}, expected all 0")
            # The old jobs' buffers get fresh copies: their contents may have been written
            # by a job that ran before the reset.
            for q, descs in resubmit.items():
                resubmit[q] = [env.gen.hash_job(d.mode, d.src_len, d.out_len) for d in descs]
            await ClockCycles(env.clk, 2000)
            await self.setup_queues(sq_log2=5, cq_log2=5)
        for q, descs in resubmit.items():
            if descs:
                await drv.submit(q, descs)
        await drv.wait_all()
        await drv.check_and_clear_irqs()
        self.report(f"PERF ras_jobs_lost {sum(len(st.outstanding) for st in env.model.queues)}")
        self.report(f"{self.get_type_name()} ({cfg.name}): {env.cpl_sb.summary()}")
