"""Refused ring configuration writes: SIZE and the ring bases of an enabled or busy queue.

Programming guide, "Setting a queue up again": a write of SIZE, SQ_BASE_LO/HI or CQ_BASE_LO/HI
while the queue is enabled or busy is refused: the register keeps its value and the AXI4-Lite
write response is SLVERR. Every other write answers OKAY; an SQ_HEAD write while enabled stays
ignored with OKAY.

1. Every queue enabled and idle: each of the five registers is written with another value on
   each queue; each write must answer SLVERR and the register read back unchanged. SQ_HEAD,
   CQ_HEAD, QCTRL and SQ_TAIL writes answer OKAY.
2. Queue 0 disabled while long jobs of it are still in flight (QSTATUS.BUSY = 1): a SIZE and
   an SQ_BASE_LO write must answer SLVERR and change nothing; the queue is enabled again and
   every descriptor completes with the rings it had (a job running at the disable may end with
   ST_ABORTED).
3. Queue 0 disabled and idle: its SIZE write answers OKAY and takes effect; the queue then runs
   a round of traffic on its new ring sizes.
"""

from cocotb.triggers import ClockCycles

import hce_queue_model as qm
from hce_test_base import HceBaseTest
from hce_tb_regs import HceRegs

RESP_OKAY = 0
RESP_SLVERR = 2
GUARDED = ("SIZE", "SQ_BASE_LO", "SQ_BASE_HI", "CQ_BASE_LO", "CQ_BASE_HI")


class HceIsoCfgRefusedTest(HceBaseTest):
    """SLVERR and no effect for SIZE and base writes to an enabled or busy queue."""

    max_cycles = 140_000

    async def _write(self, q, reg, value):
        # The driver's AxPROT (privileged, secure): the access rules allow these writes.
        return await self.env.csr.raw_write(HceRegs.q(q, getattr(HceRegs, reg)), value)

    async def _refused(self, q, reg, when):
        env = self.env
        before = await env.csr.qread(q, getattr(HceRegs, reg))
        # Another value that keeps the register's alignment and field layout.
        value = before ^ (0x0101 if reg == "SIZE" else 0x0001_0000)
        resp = await self._write(q, reg, value)
        after = await env.csr.qread(q, getattr(HceRegs, reg))
        if resp != RESP_SLVERR or after != before:
            env.driver.errors.append(f"{self.get_type_name()}: q={q} {reg} write {when}: "
                                     f"response {resp}, register 0x{before:08x} -> "
                                     f"0x{after:08x}; expected SLVERR and no change")
        return resp == RESP_SLVERR

    async def body(self):
        env = self.env
        cfg = env.cfg
        drv = env.driver
        model = env.model
        name = self.get_type_name()
        await self.setup_queues(sq_log2=4, cq_log2=4)
        refused = 0
        # 1. Enabled and idle.
        for q in range(cfg.num_queues):
            for reg in GUARDED:
                refused += await self._refused(q, reg, "while enabled")
            for reg, value in (("SQ_HEAD", 3), ("CQ_HEAD", 0), ("SQ_TAIL", 0),
                               ("QCTRL", HceRegs.qctrl_value(True))):
                resp = await self._write(q, reg, value)
                if resp != RESP_OKAY:
                    drv.errors.append(f"{name}: q={q} {reg} write: response {resp}, expected "
                                      f"OKAY")
            head = await env.csr.qread(q, HceRegs.SQ_HEAD)
            if head != 0:
                drv.errors.append(f"{name}: q={q} SQ_HEAD {head} after a write while enabled")
        await self.run_traffic({q: [env.gen.random_hash_job(qm.HASH_MODES, max_len=1000)
                                    for _ in range(3)] for q in range(cfg.num_queues)})

        # 2. Disabled while long jobs are in flight.
        long_jobs = [env.gen.hash_job(qm.MODE_SHA512, 8000) for _ in range(8)]
        await drv.submit(0, long_jobs)
        await ClockCycles(env.clk, 1500)
        await env.csr.qwrite(0, HceRegs.QCTRL, 0)
        for exp in model.queues[0].outstanding.values():
            exp.may_abort = True
        qstatus = await env.csr.qread(0, HceRegs.QSTATUS)
        busy_checked = False
        if qstatus & HceRegs.QSTATUS_BUSY:
            busy_checked = True
            for reg in ("SIZE", "SQ_BASE_LO"):
                refused += await self._refused(0, reg, "while disabled and busy")
        else:
            drv.errors.append(f"{name}: queue 0 idle 1 cycle after its disable with "
                              f"{len(long_jobs)} long jobs submitted: the busy case did not run")
        await env.csr.qwrite(0, HceRegs.QCTRL, HceRegs.qctrl_value(True))
        await drv.wait_all()
        # The aborted records set IRQ_STATUS; it is checked and cleared before queue 0 is set
        # up again (the model forgets the queue's interrupt state with its rings).
        await drv.check_and_clear_irqs()

        # 3. Disabled and idle: the SIZE write takes effect.
        await env.csr.qwrite(0, HceRegs.QCTRL, 0)
        for _ in range(200):
            qstatus = await env.csr.qread(0, HceRegs.QSTATUS)
            if not qstatus & HceRegs.QSTATUS_BUSY:
                break
            await ClockCycles(env.clk, 20)
        await drv.setup_queue(0, sq_log2=3, cq_log2=2)
        size = await env.csr.qread(0, HceRegs.SIZE)
        if size != HceRegs.size_value(3, 2):
            drv.errors.append(f"{name}: SIZE 0x{size:08x} after a write to the disabled, idle "
                              f"queue 0, expected 0x{HceRegs.size_value(3, 2):08x}")
        await self.run_traffic({0: [env.gen.random_hash_job(qm.HASH_MODES, max_len=1000)
                                    for _ in range(6)]})
        await drv.check_and_clear_irqs()
        self.report(f"{name} ({cfg.name}): {refused} writes refused with SLVERR (busy case "
                    f"{'run' if busy_checked else 'not run'}); {env.cpl_sb.summary()}")
