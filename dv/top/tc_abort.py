"""CTRL.ABORT end to end, under traffic on every queue.

Each of three rounds puts long jobs on every queue (SHA-512 and SHA3-256 over 4 to 8 KiB,
cSHAKE128 over 3 KiB, SHAKE256 with 2 to 6 KiB of output), waits a random 1,500 to 6,000 aclk
cycles and writes CTRL.ABORT. A fourth round gives every queue one SHAKE256 job with 4 to 8 KiB
of output and writes CTRL.ABORT 100 to 400 cycles after the first output burst's AW handshake,
so that the abort finds jobs in the middle of their output. The programming model says what
must follow:

* Every job running in an engine ends with ST_ABORTED and 0 output bytes; the others complete
  normally (descriptors not yet handed to a core stay in their rings and run later). A job can
  be running only if its descriptor was read before the abort, so only those jobs may end
  with ST_ABORTED, and no more of them than the engines hold (two lanes and four queued jobs
  per core).
* No engine data reaches memory after the abort: an aborted job's output buffer is either
  untouched or holds a prefix of its correct output followed by zeros up to the output length.
* The queues go on: every job after the abort completes correctly, and the block returns idle.

A round in which the abort ends no job fails, and so does an output round in which no aborted
job had begun its output: the test cannot pass without aborting. A last clean run checks that
nothing of the aborted jobs is left in the engines.
"""

from cocotb.triggers import ClockCycles, Event

import hce_queue_model as qm
from hce_test_base import HceBaseTest
from hce_tb_regs import HceRegs

ROUNDS = 3
FILL = 0x5A   # the job generator's fill of output buffers


class HceAbortTest(HceBaseTest):
    """CTRL.ABORT under traffic; zero fill; queues continue."""

    max_cycles = 120_000

    def _long_job(self):
        env = self.env
        rng = env.rng
        kind = rng.randrange(4)
        if kind == 0:
            return env.gen.hash_job(qm.MODE_SHA512, rng.randint(4096, 8192))
        if kind == 1:
            return env.gen.hash_job(qm.MODE_SHA3_256, rng.randint(4096, 8192))
        if kind == 2:
            return env.gen.hash_job(qm.MODE_CSHAKE128, rng.randint(2048, 3072), 64)
        return env.gen.hash_job(qm.MODE_SHAKE256, rng.randint(0, 300), rng.randint(2048, 6144))

    def _check_aborted(self, exp, errors):
        """The output buffer of an aborted job: untouched, or a prefix of the job's output
        followed by zeros up to the output length."""
        desc = exp.desc
        size = len(exp.output)
        got = self.env.mem.read(desc.dst_addr, size)
        if got == bytes([FILL]) * size:
            return "untouched"
        k = 0
        while k < size and got[k] == exp.output[k]:
            k += 1
        if any(got[k:]):
            errors.append(f"{self.get_type_name()}: aborted {desc.describe()}: output "
                          f"{got.hex()} is neither untouched nor the correct {k} bytes "
                          f"followed by zeros (correct output {exp.output.hex()})")
            return "bad"
        return "zero-filled" if k < size else "complete"

    def _output_job(self):
        env = self.env
        return env.gen.hash_job(qm.MODE_SHAKE256, env.rng.randint(0, 100),
                                env.rng.randint(4096, 8192))

    async def _first_output(self, exps):
        """Wait for the first AW handshake into an output buffer of exps."""
        env = self.env
        seen = Event()
        ranges = [(e.desc.dst_addr, e.desc.dst_addr + len(e.output)) for e in exps.values()]

        def on_aw(addr, beats, cycle):
            if any(lo - env.cfg.axi_bytes < addr < hi for lo, hi in ranges):
                seen.set()

        env.wr.aw_listeners.append(on_aw)
        await seen.wait()
        env.wr.aw_listeners.remove(on_aw)

    async def _round(self, index, output_round=False):
        env = self.env
        drv = env.driver
        model = env.model
        cfg = env.cfg
        fetched = []
        env.rd.ar_listeners.append(lambda addr, length, cycle: fetched.append((addr, length)))
        exps = {}
        for q in range(cfg.num_queues):
            descs = [self._output_job()] if output_round else \
                [self._long_job() for _ in range(3)]
            for exp in await drv.submit(q, descs):
                exps[(q, exp.sq_index)] = exp
        if output_round:
            await self._first_output(exps)
            await ClockCycles(env.clk, env.rng.randint(100, 400))
        else:
            await ClockCycles(env.clk, env.rng.randint(1500, 6000))
        env.rd.ar_listeners.clear()
        may_abort = 0
        for q in range(cfg.num_queues):
            for exp in model.queues[q].outstanding.values():
                slot = model.sq_slot_addr(q, exp.sq_index)
                if any(a <= slot < a + n for a, n in fetched):
                    exp.may_abort = True
                    may_abort += 1
        await env.csr.write(HceRegs.CTRL, HceRegs.CTRL_ENABLE | HceRegs.CTRL_ABORT)
        aborted = []
        drv.record_listeners.append(
            lambda q, rec, cycle: aborted.append(exps[(q, rec.sq_index)])
            if rec.status == qm.ST_ABORTED and (q, rec.sq_index) in exps else None)
        await drv.wait_all()
        drv.record_listeners.pop()
        outcomes = [self._check_aborted(exp, drv.errors) for exp in aborted]
        # An abort ends the job of each lane and the jobs queued behind it in the engine: at most
        # two lanes and the four entries of the job header crossing per core (architecture,
        # "Clock domains and resets" and "Abort (per lane)").
        lanes = (2 + 4) * cfg.num_cores
        if not aborted:
            drv.errors.append(f"{self.get_type_name()}: round {index}: the abort ended no job "
                              f"({may_abort} jobs had their descriptor read before it)")
        if output_round and "zero-filled" not in outcomes:
            drv.errors.append(f"{self.get_type_name()}: round {index}: no aborted job had begun "
                              f"its output ({', '.join(outcomes) or 'none aborted'})")
        if len(aborted) > lanes:
            drv.errors.append(f"{self.get_type_name()}: round {index}: {len(aborted)} jobs "
                              f"aborted, more than the {lanes} jobs the engines can hold")
        ctrl = await env.csr.read(HceRegs.CTRL)
        if ctrl != HceRegs.CTRL_ENABLE:
            drv.errors.append(f"{self.get_type_name()}: CTRL reads 0x{ctrl:x} after the abort, "
                              f"expected ENABLE only (ABORT self-clears)")
        await self._wait_idle()
        self.report(f"{self.get_type_name()} ({cfg.name}): round {index}: {may_abort} jobs "
                    f"fetched before the abort, {len(aborted)} aborted "
                    f"({', '.join(outcomes) or 'none'})")

    async def _wait_idle(self):
        env = self.env
        status = 0
        for _ in range(100):
            status = await env.csr.read(HceRegs.STATUS)
            if status & HceRegs.STATUS_IDLE:
                return
            await ClockCycles(env.clk, 20)
        env.driver.errors.append(f"{self.get_type_name()}: STATUS 0x{status:08x}: not idle "
                                 f"after every job of the round completed")

    async def body(self):
        env = self.env
        env.set_latency(read=(0, 20), write=(0, 20), write_resp=(0, 20))
        env.set_backpressure(0.1, max_run=2)
        env.rd.interleave = True
        await self.setup_queues(sq_log2=3, cq_log2=3)
        for index in range(ROUNDS):
            await self._round(index)
        await self._round(ROUNDS, output_round=True)
        jobs = {q: [env.gen.random_hash_job(qm.HASH_MODES, max_len=2000) for _ in range(3)]
                for q in range(env.cfg.num_queues)}
        await self.run_traffic(jobs)
        await env.driver.check_and_clear_irqs()
        self.report(f"{self.get_type_name()} ({env.cfg.name}): {env.cpl_sb.summary()}")
