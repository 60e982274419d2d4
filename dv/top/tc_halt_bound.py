"""The halt bound of HALT_ON_ERR: how many descriptors after the failing one complete after it.

Programming guide, "Errors, isolation and recovery", "Halt or continue": the unit that
decides a job's error sends the queue manager an error strobe before the record is written,
HALTED is set on it, and at most min(16, SQ entries) - 1 descriptors after the failing one (15
here: rings of 32 entries, in both configurations) are still in flight at the strobe and
complete after it, the queue manager's window of 16 jobs handed on and not completed;
every descriptor between the failing one and SQ_HEAD was handed on and gets its record, and
none from SQ_HEAD on completes until RESTART.

Queue 0 (HALT_ON_ERR) gets a long run of short jobs with one failing descriptor early in it,
so that the dispatcher, the engines and the queue manager's pipeline are full when it fails;
the other queues run random jobs with HALT_ON_ERR as well and must neither halt nor lose a
job. Three rounds, each with another error source: a mode check failure (decided by the
dispatcher's check stage), a source read error (SLVERR, decided by the retire path with the
engine's status) and a descriptor read error (SLVERR, decided at the queue manager's
hand-over). Each round measures, from the record order, the descriptors after the failing
one whose records come after the failing one's, and from SQ_HEAD the descriptors handed on
after it; the first must be within the bound, the records must be exactly the descriptors up
to SQ_HEAD, and after RESTART every held descriptor completes.
"""

from cocotb.triggers import ClockCycles

import hce_queue_model as qm
from hce_test_base import HceBaseTest
from hce_tb_memory import AXI_SLVERR
from hce_tb_regs import HceRegs

BAD_MODE = 0x07
RUN = 24
FAIL_AT = 3
SQ_LOG2 = 5
# Jobs of one queue handed on and not completed, at most (programming guide, "Halt or
# continue").
JOB_WINDOW = 16


class HceHaltBoundTest(HceBaseTest):
    """HALT_ON_ERR: descriptors completing after the failing one, against the bound."""

    max_cycles = 80_000

    def _job(self):
        env = self.env
        return env.gen.hash_job(env.rng.choice((qm.MODE_SHA256, qm.MODE_SHA3_256,
                                                qm.MODE_SHA224)), env.rng.randint(0, 300))

    def _arm(self, run):
        """Set up more of a round's conditions once its descriptors are made (none here)."""

    async def _wait_halted(self):
        env = self.env
        for _ in range(2000):
            qstatus = await env.csr.qread(0, HceRegs.QSTATUS)
            if qstatus & HceRegs.QSTATUS_HALTED and not qstatus & HceRegs.QSTATUS_BUSY:
                return qstatus
            await ClockCycles(env.clk, 50)
        raise AssertionError(f"{self.get_type_name()}: queue 0 not halted and idle "
                             f"(QSTATUS 0x{qstatus:08x})")

    async def _round(self, kind, bound):
        env = self.env
        drv = env.driver
        model = env.model
        name = self.get_type_name()
        st = model.queues[0]
        run = [self._job() for _ in range(RUN)]
        first = st.sq_tail
        fail = (first + FAIL_AT) % st.sq_size
        if kind == "mode":
            run[FAIL_AT].mode = BAD_MODE
        elif kind == "read":
            run[FAIL_AT] = bad = env.gen.hash_job(qm.MODE_SHA256, 200)
            env.mem.add_fault(bad.src_addr + env.rng.randrange(bad.src_len), 1, AXI_SLVERR,
                              False)
        else:
            env.mem.add_fault(model.sq_slot_addr(0, fail), qm.DESC_BYTES, AXI_SLVERR, False)
        self._arm(run)
        order = []
        listener = (lambda q, rec, cycle: order.append(rec.sq_index) if q == 0 else None)
        drv.record_listeners.append(listener)
        for desc in run:
            drv.write_descriptor(0, desc)
        await drv.doorbell(0)
        qstatus = await self._wait_halted()
        await ClockCycles(env.clk, 500)
        drv.record_listeners.remove(listener)
        env.mem.clear_faults()
        head = await env.csr.qread(0, HceRegs.SQ_HEAD)
        size = st.sq_size
        handed_after = (head - fail - 1) % size
        if fail not in order:
            raise AssertionError(f"{name} ({kind}): no record for the failing descriptor "
                                 f"sq_index {fail}")
        after_fail = order[order.index(fail) + 1:]
        late = [i for i in after_fail if (i - fail) % size < RUN]
        expected = {(fail + 1 + k) % size for k in range(handed_after)}
        got = {i for i in order if 0 < (i - fail) % size < RUN}
        if got != expected:
            drv.errors.append(f"{name} ({kind}): records after the failing sq_index {fail}: "
                              f"{sorted(got)}, expected those before SQ_HEAD {head}: "
                              f"{sorted(expected)}")
        if len(late) > bound:
            drv.errors.append(f"{name} ({kind}): {len(late)} descriptors after the failing one "
                              f"completed after it, the programming guide's bound is {bound}")
        err = (qstatus >> HceRegs.QSTATUS_ERR_LSB) & 0xFF
        if err == qm.ST_OK:
            drv.errors.append(f"{name} ({kind}): QSTATUS 0x{qstatus:08x}: LAST_ERR is ST_OK")
        held = model.halt_at(0, head)
        await ClockCycles(env.clk, 2000)
        if len(held) != (RUN - FAIL_AT - 1 - handed_after):
            drv.errors.append(f"{name} ({kind}): {len(held)} descriptors held at the halt, "
                              f"expected {RUN - FAIL_AT - 1 - handed_after}")
        await env.csr.qwrite(0, HceRegs.QCTRL, HceRegs.qctrl_value(True, True) |
                             HceRegs.QCTRL_RESTART)
        model.restart(0, held)
        await drv.wait_all()
        self.report(f"PERF halt_late_{kind} {len(late)} descriptors limit {bound}")
        self.report(f"{name} ({env.cfg.name}): {kind} error at sq_index {fail}: {handed_after} "
                    f"handed on after it, {len(late)} completed after it (bound {bound}), "
                    f"{len(held)} held until RESTART")

    async def body(self):
        env = self.env
        cfg = env.cfg
        drv = env.driver
        env.set_latency(read=(0, 10), write=(0, 10))
        bound = min(JOB_WINDOW, 1 << SQ_LOG2) - 1
        await drv.init_global()
        for q in range(cfg.num_queues):
            await drv.setup_queue(q, sq_log2=SQ_LOG2, cq_log2=SQ_LOG2, halt_on_err=True)
        others = {q: [env.gen.random_hash_job(qm.HASH_MODES, max_len=1000) for _ in range(8)]
                  for q in range(1, cfg.num_queues)}
        for q, descs in others.items():
            await drv.submit(q, descs)
        for kind in ("mode", "read", "desc"):
            await self._round(kind, bound)
        await drv.wait_all()
        for q in range(1, cfg.num_queues):
            qstatus = await env.csr.qread(q, HceRegs.QSTATUS)
            if qstatus & HceRegs.QSTATUS_HALTED:
                drv.errors.append(f"{self.get_type_name()}: queue {q} halted (QSTATUS "
                                  f"0x{qstatus:08x}) by another queue's errors")
        await drv.check_and_clear_irqs()
        self.report(f"{self.get_type_name()} ({cfg.name}): {env.cpl_sb.summary()}")
