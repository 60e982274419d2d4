"""HALT_ON_ERR: the queue halts on the retire path's error strobe, before the error's record.

Programming guide, "Errors, isolation and recovery", "Halt or continue": the unit that decides
a job's status (for a source read error, the dispatcher's retire path when the engine's status
arrives) sends the queue manager an error strobe in that cycle, before the completion record
is written; HALTED is set on the strobe, and no descriptor of the queue is handed on in or
after the second aclk cycle after it. Dispatcher microarchitecture, "Retire path, per core": a
job's status moves it into the wait FIFO whatever the write DMA holds; a job that wrote output
waits there for the write DMA's done, jobs leave it in order, and only then is the completion
offered. Padding and framing, "Errors": a poisoned stream ends its job with no output.

One round of the halt-bound test (``HceHaltBoundTest``) with a source read error (SLVERR) at
descriptor 3 of a run of 24 on queue 0, every other job of the run a SHA3-256 job (no dual-lane
pairing, so the one core of Secure-boot runs the run in order), and the write response of the
output of the descriptor just before the failing one held back by HOLD_CYCLES aclk cycles.
The failing job's status reaches the retire path while that response is held, so its queue must
read QSTATUS.HALTED = 1 before the held response is sent; its completion, which waits behind
the held write, comes only after it. The other queues are configured with HALT_ON_ERR and stay
idle, so that no job of theirs takes the write slots between the two (Secure-boot has two) and
holds the failing job's status back. The bound checker's ``a_halt_strobe`` (no descriptor handed
on from the second cycle after a strobe until RESTART) runs throughout; the round's own checks
(records exactly the descriptors before SQ_HEAD, the halt bound, LAST_ERR, the held descriptors
completing after RESTART) are the halt-bound test's.
"""

from cocotb.triggers import ClockCycles

import hce_queue_model as qm
from hce_tb_clock import HceTbClock
from hce_tb_regs import HceRegs
from tc_halt_bound import FAIL_AT, HceHaltBoundTest, JOB_WINDOW, SQ_LOG2

# aclk cycles the held write response comes late: far longer than the failing job takes to
# reach the retire path after its predecessor's output.
HOLD_CYCLES = 3000
# aclk cycles between QSTATUS polls while waiting for HALTED.
POLL_CYCLES = 8
# Bytes held from a job's destination address: more than any digest of the run.
HOLD_BYTES = 64


class HceHaltStrobeTest(HceHaltBoundTest):
    """HALT_ON_ERR: HALTED on the retire path's strobe, before the error's completion."""

    max_cycles = 40_000

    def _job(self):
        env = self.env
        return env.gen.hash_job(qm.MODE_SHA3_256, env.rng.randint(0, 300))

    def _arm(self, run):
        env = self.env
        before = run[FAIL_AT - 1]
        self.held = (before.dst_addr, before.dst_addr + HOLD_BYTES)
        self.released = None
        env.wr.hold_responses(before.dst_addr, HOLD_BYTES, HOLD_CYCLES)
        env.wr.hold_responses(run[FAIL_AT].dst_addr, HOLD_BYTES, HOLD_CYCLES)
        env.wr.listeners.append(self._on_write)

    def _on_write(self, addr, length, cycle):
        lo, hi = self.held
        if self.released is None and addr < hi and lo < addr + length:
            self.released = cycle

    async def _wait_halted(self):
        env = self.env
        name = self.get_type_name()
        start = HceTbClock.cycle()
        seen = None
        while HceTbClock.cycle() - start < 2 * HOLD_CYCLES:
            qstatus = await env.csr.qread(0, HceRegs.QSTATUS)
            if qstatus & HceRegs.QSTATUS_HALTED:
                seen = HceTbClock.cycle()
                break
            await ClockCycles(env.clk, POLL_CYCLES)
        if seen is None:
            env.driver.errors.append(f"{name}: queue 0 not halted within {2 * HOLD_CYCLES} "
                                     f"cycles of the doorbell")
        elif self.released is not None and self.released <= seen:
            env.driver.errors.append(
                f"{name}: QSTATUS.HALTED first read 1 at cycle {seen}, after the held write "
                f"response of the descriptor before the failing one (cycle {self.released}): "
                f"the queue did not halt on the retire path's error strobe")
        self.report(f"{name} ({env.cfg.name}): HALTED read at cycle {seen}, "
                    f"{seen - start if seen is not None else '-'} cycles after the doorbell; "
                    f"held response sent at cycle {self.released}")
        qstatus = await super()._wait_halted()
        env.wr.listeners.remove(self._on_write)
        env.wr.clear_holds()
        return qstatus

    async def body(self):
        env = self.env
        cfg = env.cfg
        drv = env.driver
        env.set_latency(read=(0, 10), write=(0, 10))
        await drv.init_global()
        for q in range(cfg.num_queues):
            await drv.setup_queue(q, sq_log2=SQ_LOG2, cq_log2=SQ_LOG2, halt_on_err=True)
        await self._round("read", min(JOB_WINDOW, 1 << SQ_LOG2) - 1)
        await drv.wait_all()
        for q in range(1, cfg.num_queues):
            qstatus = await env.csr.qread(q, HceRegs.QSTATUS)
            if qstatus & HceRegs.QSTATUS_HALTED:
                drv.errors.append(f"{self.get_type_name()}: queue {q} halted (QSTATUS "
                                  f"0x{qstatus:08x}) by another queue's errors")
        await drv.check_and_clear_irqs()
        self.report(f"{self.get_type_name()} ({cfg.name}): {env.cpl_sb.summary()}")
