"""Recovery from failed completion-record writes, checked by software that polls the phase.

Queue 0 has a ring of four records and runs jobs one at a time, so the model knows which
descriptor's record lands in which slot. Two record writes fail with SLVERR on their whole
slot: one on the first pass over the ring (the slot still holds the zeros it was set up with,
phase 0, which is the second pass's phase) and one on the second pass (the slot holds the
first pass's record, phase 1, which is the third pass's phase). After each failure the test
does what the programming guide's "Failed completion record" says: it reads CPL_FAIL_IDX, steps
over the slot, writes the slot's phase byte with the failed pass's phase, so that the slot
does not read as a record of the next pass, and writes RESTART. The jobs go on for more than
three passes. HcePhasePoller, which takes a record when its slot's phase matches the pass,
must take exactly the driver's records: a stale slot with the next pass's phase would be taken
as a record before the engine writes it, and differ.
"""

from cocotb.triggers import ClockCycles

import hce_queue_model as qm
from hce_phase_poller import HcePhasePoller
from hce_tb_memory import AXI_SLVERR
from hce_tb_regs import HceRegs
from hce_test_base import HceBaseTest

CPL_FAIL_IDX = 0x30           # QUEUE[n].CPL_FAIL_IDX: SLOT [15:0], SQ_INDEX [31:16]
RING_LOG2 = 2
JOBS = 15
FAIL_AT = (2, 5)              # slot 2 on the first pass, slot 1 on the second
PHASE_BYTE = 4


class HceCplFailRecoverTest(HceBaseTest):
    """Failed record writes leave no slot that a phase-polling reader takes as new."""

    max_cycles = 400_000

    async def _wait_tail(self, q, count):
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

    async def _recover(self, q, n, exp, poller):
        """The programming guide's recovery from the failed record write of record n."""
        env = self.env
        drv = env.driver
        model = env.model
        name = self.get_type_name()
        size = model.queues[q].cq_size
        fail_idx = await env.csr.qread(q, CPL_FAIL_IDX)
        if fail_idx != (exp.sq_index << 16 | n % size):
            drv.errors.append(f"{name}: q={q} CPL_FAIL_IDX 0x{fail_idx:08x}, expected slot "
                              f"{n % size} and sq_index {exp.sq_index}")
        env.mem.clear_faults()
        slot_addr = model.cq_slot_addr(q, n)
        env.mem.write(slot_addr + PHASE_BYTE, bytes([poller.phase_of(q, n)]))
        poller.skip(q)
        drv.skip_record(q)
        await env.csr.qwrite(q, HceRegs.QCTRL,
                             HceRegs.qctrl_value(True, model.queues[q].halt_on_err) |
                             HceRegs.QCTRL_RESTART)
        model.restart(q, [])

    async def body(self):
        env = self.env
        cfg = env.cfg
        drv = env.driver
        model = env.model
        name = self.get_type_name()
        poller = HcePhasePoller(env)
        env.set_latency(read=(0, 20), write=(0, 20), write_resp=(0, 30))
        env.set_backpressure(0.1)
        q = 0
        await drv.init_global()
        await drv.setup_queue(q, sq_log2=3, cq_log2=RING_LOG2)
        st = model.queues[q]
        for n in range(JOBS):
            desc = env.gen.hash_job(env.rng.choice(qm.HASH_MODES), env.rng.randint(0, 400))
            if n not in FAIL_AT:
                await drv.submit(q, [desc])
                while st.outstanding:
                    await ClockCycles(env.clk, 50)
                continue
            env.mem.add_fault(model.cq_slot_addr(q, st.cq_written), qm.CPL_BYTES, AXI_SLVERR,
                              True)
            exp = (await drv.submit(q, [desc]))[0]
            await self._wait_tail(q, st.cq_written + 1)
            model.record_lost(q, exp.sq_index, qm.ST_WR_SLVERR)
            await self._recover(q, n, exp, poller)
        await drv.wait_all()
        await drv.check_and_clear_irqs()
        compared = poller.check(name)
        drv.errors.extend(poller.errors)
        self.report(f"{name} ({cfg.name}): {env.cpl_sb.summary()}, {compared} records taken "
                    f"by phase over {JOBS >> RING_LOG2} passes, {len(FAIL_AT)} failed record "
                    f"writes recovered")
