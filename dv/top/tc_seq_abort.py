"""CTRL.ABORT during chain and tree jobs: every job that an engine holds ends with ST_ABORTED
and writes nothing; the others, and the jobs after the abort, complete as the model says.

Each of two rounds puts long jobs on every queue (chains of 100 to 255 steps with two-block
templates, trees of 200 to 600 leaves), waits a random 1,500 to 6,000 aclk cycles and writes
CTRL.ABORT. Only jobs whose descriptor was read before the abort may end with ST_ABORTED
(programming model, "Chain and tree checks": abort ends a running chain or tree job with no
output); an aborted job's output buffer must be untouched. A round in which the abort ends no
job fails. Chain and tree jobs after the rounds check that the sequencers start clean.
"""

from cocotb.triggers import ClockCycles

import hce_queue_model as qm
import hce_seq_model as sm
from hce_seq_jobs import chain_job, chain_spec, install, tree_job, tree_spec
from hce_tb_regs import HceRegs
from hce_test_base import HceBaseTest

ROUNDS = 2
FILL = 0x5A  # the fill of output buffers (hce_seq_jobs)


class HceSeqAbortTest(HceBaseTest):
    """CTRL.ABORT mid-chain and mid-tree."""

    max_cycles = 540_000

    def _long_job(self):
        env = self.env
        rng = env.rng
        mode = rng.choice((sm.MODE_SHA256, sm.MODE_SHA512))
        if rng.random() < 0.5:
            top = sm.TMPL_MAX[mode]
            spec = chain_spec(rng, mode, steps=rng.randint(100, 255), tmpl_len=top)
            return chain_job(env, mode, spec)
        # n at most 48 for SHA-512: the one-part stack of a 600-leaf tree fits (no spill).
        n = rng.randint(16, 32 if mode == sm.MODE_SHA256 else 48)
        return tree_job(env, mode, tree_spec(rng, mode, leaves=rng.randint(200, 600), n=n))

    async def _round(self, index):
        env = self.env
        drv = env.driver
        model = env.model
        fetched = []
        env.rd.ar_listeners.append(lambda addr, length, cycle: fetched.append((addr, length)))
        exps = {}
        for q in range(env.cfg.num_queues):
            for exp in await drv.submit(q, [self._long_job() for _ in range(2)]):
                exps[(q, exp.sq_index)] = exp
        await ClockCycles(env.clk, env.rng.randint(1500, 6000))
        env.rd.ar_listeners.clear()
        for q in range(env.cfg.num_queues):
            for exp in model.queues[q].outstanding.values():
                slot = model.sq_slot_addr(q, exp.sq_index)
                if any(a <= slot < a + n for a, n in fetched):
                    exp.may_abort = True
        await env.csr.write(HceRegs.CTRL, HceRegs.CTRL_ENABLE | HceRegs.CTRL_ABORT)
        aborted = []
        drv.record_listeners.append(
            lambda q, rec, cycle: aborted.append(exps[(q, rec.sq_index)])
            if rec.status == qm.ST_ABORTED and (q, rec.sq_index) in exps else None)
        await drv.wait_all(max_idle=400_000)
        drv.record_listeners.pop()
        for exp in aborted:
            size = exp.desc.spec.n
            got = env.mem.read(exp.desc.dst_addr, size)
            if got != bytes([FILL]) * size:
                drv.errors.append(f"{self.get_type_name()}: aborted {exp.desc.describe()}: "
                                  f"output buffer written ({got.hex()})")
        if not aborted:
            drv.errors.append(f"{self.get_type_name()}: round {index}: the abort ended no job")
        self.report(f"{self.get_type_name()} ({env.cfg.name}): round {index}: "
                    f"{len(aborted)} jobs aborted")

    async def body(self):
        env = self.env
        rng = env.rng
        install(env)
        env.set_latency(read=(0, 20), write=(0, 20), write_resp=(0, 20))
        await self.setup_queues(sq_log2=3, cq_log2=3)
        for index in range(ROUNDS):
            await self._round(index)
        jobs = {}
        for q in range(env.cfg.num_queues):
            mode = rng.choice((sm.MODE_SHA256, sm.MODE_SHA512, sm.MODE_SHAKE256))
            jobs[q] = [chain_job(env, mode, chain_spec(rng, mode)),
                       tree_job(env, mode, tree_spec(rng, mode))]
        await self.run_traffic(jobs, max_idle=100_000)
        self.report(f"{self.get_type_name()} ({env.cfg.name}): {env.cpl_sb.summary()}")
