"""Halt-on-error policy and queue restart.

Queue 0 runs with HALT_ON_ERR = 1 and gets a run of descriptors with one bad mode in the
middle. Once its error record is written the queue must halt: QSTATUS.HALTED and the queue's
STATUS halted bit set, QSTATUS reporting ST_BAD_MODE, SQ_HEAD at the first descriptor not handed
to the dispatcher (after the bad one). Exactly the descriptors before SQ_HEAD get records, none
after it, while the other queues (HALT_ON_ERR = 1 too, no errors) finish their jobs. After
RESTART the held descriptors complete and the queue runs again.
"""

from cocotb.triggers import ClockCycles

import hce_queue_model as qm
from hce_test_base import HceBaseTest
from hce_tb_regs import HceRegs


class HceHaltRestartTest(HceBaseTest):
    """HALT_ON_ERR, SQ_HEAD at the halt, RESTART."""

    max_cycles = 300_000

    async def body(self):
        env = self.env
        cfg = env.cfg
        drv = env.driver
        gen = env.gen
        name = self.get_type_name()
        await drv.init_global()
        for q in range(cfg.num_queues):
            await drv.setup_queue(q, sq_log2=5, cq_log2=5, halt_on_err=True)
        bad_at = 4
        descs = [gen.hash_job(env.rng.choice((qm.MODE_SHA256, qm.MODE_SHA3_256)),
                              env.rng.randint(0, 2000)) for _ in range(16)]
        descs[bad_at].mode = 0x07
        err_seen = []
        drv.record_listeners.append(
            lambda q, rec, cycle: err_seen.append(rec) if q == 0 and rec.status else None)
        others = {q: [gen.random_hash_job(qm.HASH_MODES, max_len=1500) for _ in range(6)]
                  for q in range(1, cfg.num_queues)}
        for q, d in others.items():
            await drv.submit(q, d)
        await drv.submit(0, descs)
        for _ in range(400):
            if err_seen:
                break
            await ClockCycles(env.clk, 50)
        if not err_seen:
            raise AssertionError(f"{name}: no error record for the bad descriptor on queue 0")
        qstatus = 0
        for _ in range(100):
            qstatus = await env.csr.qread(0, HceRegs.QSTATUS)
            if qstatus & HceRegs.QSTATUS_HALTED and not qstatus & HceRegs.QSTATUS_BUSY:
                break
            await ClockCycles(env.clk, 50)
        if not qstatus & HceRegs.QSTATUS_HALTED:
            raise AssertionError(f"{name}: queue 0 not halted after its error record "
                                 f"(QSTATUS 0x{qstatus:08x})")
        if (qstatus >> HceRegs.QSTATUS_ERR_LSB) & 0xFF != qm.ST_BAD_MODE:
            drv.errors.append(f"{name}: QSTATUS 0x{qstatus:08x}: last error is not ST_BAD_MODE")
        status = await env.csr.read(HceRegs.STATUS)
        if not (status >> HceRegs.STATUS_HALTED_LSB) & 1:
            drv.errors.append(f"{name}: STATUS 0x{status:08x}: queue 0 halted bit clear")
        head = await env.csr.qread(0, HceRegs.SQ_HEAD)
        if not bad_at < head <= len(descs):
            drv.errors.append(f"{name}: SQ_HEAD {head} at the halt, expected after the bad "
                              f"descriptor ({bad_at}) and at most {len(descs)}")
            head = min(max(head, bad_at + 1), len(descs))
        held = env.model.halt_at(0, head)
        # Everything before SQ_HEAD completes; nothing after it (a record for a held
        # descriptor finds no expectation and is reported by the completion scoreboard).
        await drv.wait_all()
        await ClockCycles(env.clk, 2000)
        status = await env.csr.read(HceRegs.STATUS)
        if status & (((1 << cfg.num_queues) - 2) << HceRegs.STATUS_HALTED_LSB):
            drv.errors.append(f"{name}: STATUS 0x{status:08x}: a queue without errors halted")
        await env.csr.qwrite(0, HceRegs.QCTRL, HceRegs.qctrl_value(True, True) |
                             HceRegs.QCTRL_RESTART)
        env.model.restart(0, held)
        more = [gen.hash_job(qm.MODE_SHA512, env.rng.randint(0, 500)) for _ in range(3)]
        await drv.submit(0, more)
        await drv.wait_all()
        qstatus = await env.csr.qread(0, HceRegs.QSTATUS)
        ctrl = await env.csr.qread(0, HceRegs.QCTRL)
        if qstatus & HceRegs.QSTATUS_HALTED or ctrl & HceRegs.QCTRL_RESTART:
            drv.errors.append(f"{name}: after RESTART QSTATUS 0x{qstatus:08x} QCTRL "
                              f"0x{ctrl:08x} (HALTED and RESTART must read 0)")
        await drv.check_and_clear_irqs()
        self.report(f"{name} ({cfg.name}): halted at SQ_HEAD {head}, {len(held)} held, "
                    f"{env.cpl_sb.summary()}")
