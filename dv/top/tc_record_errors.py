"""Completion-record write errors: SLVERR and DECERR on the write of a record.

The programming guide, "Failed completion record": a failed record write sets
IRQ_STATUS.CQ[q] and IRQ_STATUS.ERR, halts the queue whatever HALT_ON_ERR says, with LAST_ERR
ST_CPL_SLVERR or ST_CPL_DECERR, and CQ_TAIL still advances. The record is lost (its slot keeps
what it held); its job's output was written before the record and stays correct.

Queue 0 (continue policy) gets SLVERR on the whole of one completion slot, queue 1 (halt
policy) DECERR on another. Each queue's jobs are submitted one at a time, so the model knows
which descriptor's record lands in the faulty slot. After the failure each queue is halted with
SQ_HEAD after the job, takes no new job until RESTART and then completes the ones waiting, its
next records filling the following slots. The other queues (in Secure-boot there are none) run
random jobs throughout and must not notice. CQ_TAIL, QSTATUS and the interrupt status are
checked against the model after each failure.
"""

import cocotb
from cocotb.triggers import ClockCycles

import hce_queue_model as qm
from hce_test_base import HceBaseTest
from hce_tb_memory import AXI_DECERR, AXI_SLVERR
from hce_tb_regs import HceRegs


class HceRecordErrorsTest(HceBaseTest):
    """A record's own write error: reported, counted, policy applied, ring advances."""

    max_cycles = 57_000

    async def _one_by_one(self, q, count, fail_at, resp):
        """Run `count` jobs on queue q one at a time; the record of job `fail_at` hits a fault
        range covering its whole completion slot."""
        env = self.env
        drv = env.driver
        model = env.model
        st = model.queues[q]
        name = self.get_type_name()
        for n in range(count):
            desc = env.gen.hash_job(env.rng.choice(qm.HASH_MODES), env.rng.randint(0, 600))
            if n != fail_at:
                await drv.submit(q, [desc])
                while model.queues[q].outstanding:
                    await ClockCycles(env.clk, 50)
                continue
            slot = model.cq_slot_addr(q, st.cq_written)
            env.mem.add_fault(slot, qm.CPL_BYTES, resp, True)
            exp = (await drv.submit(q, [desc]))[0]
            status = qm.ST_WR_DECERR if resp == AXI_DECERR else qm.ST_WR_SLVERR
            last_err = qm.ST_CPL_DECERR if resp == AXI_DECERR else qm.ST_CPL_SLVERR
            await self._wait_tail(q, st.cq_written + 1)
            model.record_lost(q, exp.sq_index, status)
            drv.skip_record(q)
            env.mem.clear_faults()
            out = env.mem.read(desc.dst_addr, len(exp.output))
            if exp.status == qm.ST_OK and out != exp.output:
                drv.errors.append(f"{name}: q={q} {desc.describe()}: output {out.hex()} with "
                                  f"its record lost, expected {exp.output.hex()}")
            qstatus = await env.csr.qread(q, HceRegs.QSTATUS)
            halted = bool(qstatus & HceRegs.QSTATUS_HALTED)
            if (qstatus >> HceRegs.QSTATUS_ERR_LSB) & 0xFF != last_err or not halted:
                drv.errors.append(f"{name}: q={q} QSTATUS 0x{qstatus:08x} after the record "
                                  f"write {qm.STATUS_NAMES[status]}: expected LAST_ERR "
                                  f"{qm.STATUS_NAMES[last_err]}, HALTED=1")
            irq = await env.csr.read(HceRegs.IRQ_STATUS)
            if not irq & (1 << q) or not irq & HceRegs.IRQ_ERR:
                drv.errors.append(f"{name}: q={q} IRQ_STATUS 0x{irq:03x} after the record "
                                  f"write error: CQ[{q}] and ERR must be set")
            await self._held_until_restart(q)

    async def _wait_tail(self, q, count):
        """Wait until the queue's CQ_TAIL has moved past `count` records."""
        env = self.env
        size = env.model.queues[q].cq_size
        tail = None
        for _ in range(400):
            tail = await env.csr.qread(q, HceRegs.CQ_TAIL)
            if tail == count % size:
                return
            await ClockCycles(env.clk, 50)
        raise AssertionError(f"{self.get_type_name()}: q={q} CQ_TAIL {tail} does not reach "
                             f"{count % size} after the failed record write")

    async def _held_until_restart(self, q):
        env = self.env
        drv = env.driver
        model = env.model
        head_before = model.queues[q].sq_tail
        late = [env.gen.hash_job(qm.MODE_SHA256, env.rng.randint(0, 300)) for _ in range(2)]
        for desc in late:
            drv.write_descriptor(q, desc)
        held = model.halt_at(q, head_before)
        await drv.doorbell(q)
        await ClockCycles(env.clk, 3000)
        head = await env.csr.qread(q, HceRegs.SQ_HEAD)
        if head != head_before:
            drv.errors.append(f"{self.get_type_name()}: q={q} SQ_HEAD {head} while halted by a "
                              f"record write error, the model expects {head_before}")
        await env.csr.qwrite(q, HceRegs.QCTRL,
                             HceRegs.qctrl_value(True, model.queues[q].halt_on_err) |
                             HceRegs.QCTRL_RESTART)
        model.restart(q, held)
        while model.queues[q].outstanding:
            await ClockCycles(env.clk, 50)

    async def body(self):
        env = self.env
        cfg = env.cfg
        drv = env.driver
        env.set_latency(read=(0, 20), write=(0, 20), write_resp=(0, 30))
        env.set_backpressure(0.1)
        await drv.init_global()
        await drv.setup_queue(0, sq_log2=3, cq_log2=3)
        await drv.setup_queue(1, sq_log2=3, cq_log2=3, halt_on_err=True)
        for q in range(2, cfg.num_queues):
            await drv.setup_queue(q, sq_log2=4, cq_log2=4)
        others = {q: [env.gen.random_hash_job(qm.HASH_MODES, max_len=2000) for _ in range(8)]
                  for q in range(2, cfg.num_queues)}
        background = cocotb.start_soon(self.run_traffic(others)) if others else None
        # Slot 6 of an 8-slot ring on queue 0: the ring wraps after the failure too.
        await self._one_by_one(0, 11, 6, AXI_SLVERR)
        await self._one_by_one(1, 5, 2, AXI_DECERR)
        if background is not None:
            await background
        await drv.wait_all()
        await drv.check_and_clear_irqs()
        self.report(f"{self.get_type_name()} ({cfg.name}): {env.cpl_sb.summary()}")
