"""Halt-on-error policy and queue restart, with SQ_HEAD predicted by the queue model.

Every queue runs with HALT_ON_ERR = 1; only queue 0 gets errors (a bad mode), the others run
random jobs and must neither halt nor lose a job.

Phase 1: queue 0 gets a run of descriptors that ends with the bad one. The programming model
says a halted queue fetches nothing more and SQ_HEAD names the first descriptor not handed on,
so the model knows SQ_HEAD exactly: the index after the bad descriptor. Once the queue is
halted and idle, four more descriptors are written and the doorbell rung: none may complete and
SQ_HEAD must not move until RESTART, after which all four complete.

Phase 2: a run with the bad descriptor fourth, the later ones (four more than the halt bound)
already in the ring when it fails. Descriptors already read out of the prefetch buffer complete
normally, the others wait: the completed ones must be the descriptors right after the bad one,
in ring order with no gap (the model's halt point), at most the programming guide's halt bound
of them (2 x NumCores + 6), and SQ_HEAD must name the first one without a record; for 2,000
cycles no more records come on the halted queue. After RESTART the held descriptors and three
more complete.

QSTATUS.HALTED, LAST_ERR and the queue's STATUS bit are checked at each halt; HALTED and
RESTART read 0 after the restart.
"""

from cocotb.triggers import ClockCycles

import hce_queue_model as qm
from hce_test_base import HceBaseTest
from hce_tb_regs import HceRegs

BAD_MODE = 0x07


class HceHaltRestartTest(HceBaseTest):
    """HALT_ON_ERR, SQ_HEAD at the halt from the model, RESTART."""

    max_cycles = 63_000

    def _job(self, max_len=2000):
        env = self.env
        return env.gen.hash_job(env.rng.choice((qm.MODE_SHA256, qm.MODE_SHA3_256)),
                                env.rng.randint(0, max_len))

    async def _wait_halted(self, err_seen):
        """Wait for queue 0's error record, then for the queue to be halted and idle."""
        env = self.env
        name = self.get_type_name()
        for _ in range(400):
            if err_seen:
                break
            await ClockCycles(env.clk, 50)
        if not err_seen:
            raise AssertionError(f"{name}: no error record for the bad descriptor on queue 0")
        err_seen.clear()
        # The jobs handed on before the halt finish first; with one core (Secure-boot) and the
        # dispatcher's window that is up to about seven jobs of up to 2,000 bytes.
        qstatus = 0
        for _ in range(400):
            qstatus = await env.csr.qread(0, HceRegs.QSTATUS)
            if qstatus & HceRegs.QSTATUS_HALTED and not qstatus & HceRegs.QSTATUS_BUSY:
                break
            await ClockCycles(env.clk, 50)
        if not qstatus & HceRegs.QSTATUS_HALTED or qstatus & HceRegs.QSTATUS_BUSY:
            raise AssertionError(f"{name}: queue 0 not halted and idle after its error record "
                                 f"(QSTATUS 0x{qstatus:08x})")
        if (qstatus >> HceRegs.QSTATUS_ERR_LSB) & 0xFF != qm.ST_BAD_MODE:
            env.driver.errors.append(f"{name}: QSTATUS 0x{qstatus:08x}: last error is not "
                                     f"ST_BAD_MODE")
        status = await env.csr.read(HceRegs.STATUS)
        if not (status >> HceRegs.STATUS_HALTED_LSB) & 1:
            env.driver.errors.append(f"{name}: STATUS 0x{status:08x}: queue 0 halted bit clear")

    async def _check_head(self, expected, when):
        head = await self.env.csr.qread(0, HceRegs.SQ_HEAD)
        if head != expected:
            self.env.driver.errors.append(f"{self.get_type_name()}: SQ_HEAD {head} {when}, the "
                                          f"queue model expects {expected}")

    async def _restart(self, held):
        env = self.env
        await env.csr.qwrite(0, HceRegs.QCTRL, HceRegs.qctrl_value(True, True) |
                             HceRegs.QCTRL_RESTART)
        env.model.restart(0, held)

    async def body(self):
        env = self.env
        cfg = env.cfg
        drv = env.driver
        model = env.model
        name = self.get_type_name()
        await drv.init_global()
        for q in range(cfg.num_queues):
            await drv.setup_queue(q, sq_log2=5, cq_log2=5, halt_on_err=True)
        err_seen = []
        drv.record_listeners.append(
            lambda q, rec, cycle: err_seen.append(rec) if q == 0 and rec.status else None)
        others = {q: [env.gen.random_hash_job(qm.HASH_MODES, max_len=1500) for _ in range(6)]
                  for q in range(1, cfg.num_queues)}
        for q, d in others.items():
            await drv.submit(q, d)

        # Phase 1: the bad descriptor is the last one in the ring.
        run = [self._job() for _ in range(5)]
        run[-1].mode = BAD_MODE
        await drv.submit(0, run)
        await self._wait_halted(err_seen)
        expected_head = model.queues[0].sq_tail
        await self._check_head(expected_head, "at the halt")
        late = [self._job(500) for _ in range(4)]
        for desc in late:
            drv.write_descriptor(0, desc)
        held = model.halt_at(0, expected_head)
        await drv.doorbell(0)
        await ClockCycles(env.clk, 3000)
        await self._check_head(expected_head, "after a doorbell on the halted queue")
        await self._restart(held)
        await drv.wait_all()

        # Phase 2: the bad descriptor has more behind it in the ring than the halt bound lets
        # complete (2 x NumCores + 6, programming guide), so that some must be held.
        run = [self._job() for _ in range(4 + 2 * cfg.num_cores + 6 + 4)]
        run[3].mode = BAD_MODE
        first_after = (model.queues[0].sq_tail + 4) % model.queues[0].sq_size
        await drv.submit(0, run)
        await self._wait_halted(err_seen)
        await ClockCycles(env.clk, 500)
        halt, stray = model.halt_point(0, first_after)
        for index in stray:
            drv.errors.append(f"{name}: sq_index {index} completed after the halt although "
                              f"sq_index {halt} before it has not")
        handed = (halt - first_after) % model.queues[0].sq_size
        bound = 2 * cfg.num_cores + 6
        if handed > bound:
            drv.errors.append(f"{name}: {handed} descriptors after the bad one completed, the "
                              f"programming guide's halt bound is {bound}")
        await self._check_head(halt, "at the halt")
        held = model.halt_at(0, halt)
        # Held descriptors stay held: no record on the halted queue until RESTART.
        quiet = []
        drv.record_listeners.append(lambda q, rec, cycle: quiet.append(rec) if q == 0 else None)
        await ClockCycles(env.clk, 2000)
        drv.record_listeners.pop()
        if quiet:
            drv.errors.append(f"{name}: {len(quiet)} records on halted queue 0 before RESTART "
                              f"(sq_index {[r.sq_index for r in quiet]})")
        await self._restart(held)
        await drv.submit(0, [env.gen.hash_job(qm.MODE_SHA512, env.rng.randint(0, 500))
                             for _ in range(3)])
        await drv.wait_all()
        await ClockCycles(env.clk, 1000)
        status = await env.csr.read(HceRegs.STATUS)
        if status & (((1 << cfg.num_queues) - 1) << HceRegs.STATUS_HALTED_LSB):
            drv.errors.append(f"{name}: STATUS 0x{status:08x}: a queue is halted at the end")
        qstatus = await env.csr.qread(0, HceRegs.QSTATUS)
        ctrl = await env.csr.qread(0, HceRegs.QCTRL)
        if qstatus & HceRegs.QSTATUS_HALTED or ctrl & HceRegs.QCTRL_RESTART:
            drv.errors.append(f"{name}: after RESTART QSTATUS 0x{qstatus:08x} QCTRL "
                              f"0x{ctrl:08x} (HALTED and RESTART must read 0)")
        await drv.check_and_clear_irqs()
        self.report(f"{name} ({cfg.name}): phase 1 halted at SQ_HEAD {expected_head}; phase 2 "
                    f"halted at SQ_HEAD {halt} with {handed} descriptors after the bad one "
                    f"handed on, {len(held)} held; {env.cpl_sb.summary()}")
