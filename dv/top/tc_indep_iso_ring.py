"""Queue isolation: a completion ring that software does not drain stops only its own queue;
the halt bound of a halting queue.

Programming model ("Completion ring slots", "Halt or continue") and the queue manager
document. Part 1: queue v (random) has a completion ring of 2^3 slots, and software stops
writing its CQ_HEAD; it gets 12 descriptors while every other queue runs random traffic. Every
other queue must finish all of its jobs while v is stuck; v must write exactly 2^3 - 1 records
(no slot overwritten, no record lost), QERR.CQ_NOROOM must read 1 and QSTATUS.HALTED 0; when
software drains the ring again, the rest of v's jobs complete. Part 2: every queue halts on
error; one queue gets a run of 24 descriptors with an ST_BAD_MODE one at a random place while
the others run traffic; at most 2 x NumCores + 6 descriptors after the failing one may be
handed on (SQ_HEAD), none beyond SQ_HEAD completes, the other queues never halt, and RESTART
finishes the rest. Part 2 repeats on three random queues. Reports ras_jobs_lost.
"""

import cocotb
from cocotb.triggers import ClockCycles

import hce_queue_model as qm
from hce_tb_regs import HceRegs
import tc_indep_ras_base as rb
from tc_indep_ras_base import HceIndepRasBase

BAD_MODE = 0x07     # no mode_e value: ST_BAD_MODE at the dispatcher's field checks


class HceIndepIsoRingTest(HceIndepRasBase):
    """Undrained completion ring; halt bound."""

    max_cycles = 110_000

    async def body(self):
        env = self.env
        cfg = env.cfg
        rng = env.rng
        self.start()
        await env.driver.init_global()
        victim = rng.randrange(cfg.num_queues)
        for q in range(cfg.num_queues):
            await env.driver.setup_queue(q, sq_log2=5, cq_log2=3 if q == victim else 5)
        await self._undrained(victim)
        for q in range(cfg.num_queues):
            await env.driver.setup_queue(q, sq_log2=5, cq_log2=5, halt_on_err=True)
        for q in rng.sample(range(cfg.num_queues), min(3, cfg.num_queues)):
            await self._halt_bound(q)
        lost = self.submitted - self.records_seen
        self.report(f"PERF ras_jobs_lost {lost}")
        if lost:
            self.error(f"{lost} descriptors without a completion record")
        await env.driver.check_and_clear_irqs()
        self.report(f"{self.get_type_name()} ({cfg.name}): {env.cpl_sb.summary()}")

    async def _undrained(self, v):
        env = self.env
        drv = env.driver
        ring = drv.rings[v]
        ring.head_task.cancel()
        ring.head_task = None
        got = []
        drv.record_listeners.append(lambda q, rec, cycle: got.append(rec) if q == v else None)
        self.submitted += 12
        for _ in range(12):
            drv.write_descriptor(v, env.gen.random_hash_job(qm.HASH_MODES, max_len=800))
        await drv.doorbell(v)
        others = {q: [env.gen.random_hash_job(qm.HASH_MODES, max_len=2000) for _ in range(8)]
                  for q in range(env.cfg.num_queues) if q != v}
        self.submitted += sum(len(d) for d in others.values())
        for q, descs in others.items():
            await drv.submit(q, descs)
        for _ in range(300):
            if all(not env.model.queues[q].outstanding for q in others):
                break
            await ClockCycles(env.clk, 200)
        else:
            self.error(f"other queues did not finish while queue {v}'s ring was full: "
                       f"{drv.outstanding_text()}")
        await ClockCycles(env.clk, 3000)
        want = (1 << 3) - 1
        if len(got) != want:
            self.error(f"queue {v} wrote {len(got)} records into an undrained ring of 8 slots, "
                       f"expected {want}")
        qerr = await env.csr.qread(v, rb.QERR)
        qs = await env.csr.qread(v, HceRegs.QSTATUS)
        if not qerr & (1 << 2) or qs & HceRegs.QSTATUS_HALTED:
            self.error(f"queue {v}: QERR 0x{qerr:x} (CQ_NOROOM expected) QSTATUS 0x{qs:x}")
        ring.head_task = cocotb.start_soon(drv._head_updater(v, ring))
        ring.head_event.set()
        await drv.wait_all()
        qerr = await env.csr.qread(v, rb.QERR)
        if qerr & (1 << 2):
            self.error(f"queue {v}: QERR.CQ_NOROOM still 1 after the ring was drained")

    async def _halt_bound(self, hq):
        env = self.env
        rng = env.rng
        drv = env.driver
        self.fails = []
        run = [env.gen.hash_job(rng.choice((qm.MODE_SHA256, qm.MODE_SHA3_256)),
                                rng.randint(0, 1500)) for _ in range(24)]
        bad = rng.randint(0, 10)
        run[bad].mode = BAD_MODE
        for q in range(env.cfg.num_queues):
            if q != hq:
                descs = [env.gen.random_hash_job(qm.HASH_MODES, max_len=1500)
                         for _ in range(6)]
                self.submitted += len(descs)
                await drv.submit(q, descs)
        self.submitted += len(run)
        exps = await drv.submit(hq, run)
        for exp in exps:
            self.case_jobs[(hq, exp.sq_index)] = exp.desc
        fails = await self.finish_case(True)
        if [(q, r.status) for q, r in fails] != [(hq, qm.ST_BAD_MODE)]:
            self.error(f"halt run on queue {hq}: failing records "
                       f"{[(q, hex(r.status)) for q, r in fails]}, expected one ST_BAD_MODE")
        for q in range(env.cfg.num_queues):
            qs = await env.csr.qread(q, HceRegs.QSTATUS)
            if qs & HceRegs.QSTATUS_HALTED:
                self.error(f"queue {q} halted after the restart (QSTATUS 0x{qs:x})")
