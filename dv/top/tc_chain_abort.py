"""CTRL.ABORT in the middle of a chain job (a tree job: tc_tree_abort).

A SHA-512 chain of 255 steps (about 21,700 eclk cycles of compression) and a SHA-256 chain of
255 steps run on two queues. Programming model, "Chain and tree checks" and "Abort": a running
chain or tree job ends with ST_ABORTED and no output (its output buffer is made unwritable at
the abort, so any later write there is a stray write; it must still hold its fill bytes), and
spill writes already issued complete into the scratch area; CTRL.ABORT self-clears. Then the
same kinds of job run again and must finish correctly: nothing of the aborted jobs is left in
the engines.

Where the configuration has a core for each job (Datacenter-RoT), both are submitted together;
once the pairing monitor has seen both job headers at their engines and a random 1,000 to
3,000 further aclk cycles have passed, one CTRL.ABORT ends both. With one core (Secure-boot,
architecture specification, "Configurations") a SHA-512 chain or tree is a whole-core job and
the two jobs never run at once, so each is submitted alone and aborted the same way while it is
the one running, one after the other: every job is still aborted mid-run, and the second runs
on the engine that the first abort ended.
"""

from cocotb.triggers import ClockCycles

import hce_queue_model as qm
import hce_seq_model as sm
from hce_tb_regs import HceRegs
from tc_chain_base import HceSeqTestBase

FILL = 0x5A   # the job generator's fill of output buffers


class HceChainAbortTest(HceSeqTestBase):
    """Abort mid-chain; the engine goes on."""

    max_cycles = 540_000
    # aclk cycles the run after the abort may go without a record: its SHA-512 chain of 255
    # steps of at most two blocks (a two-block template) takes about 60,000.
    rerun_idle = 100_000

    def _jobs(self):
        """The two long jobs, for queue 0 and queue 1."""
        gen = self.env.gen
        return (gen.random_chain_job(qm.MODE_SHA512, steps=255, pre_choices=[sm.SEQ_PRE_MEM]),
                gen.random_chain_job(qm.MODE_SHA256, steps=255, pre_choices=[sm.SEQ_PRE_MEM]))

    async def _abort_running(self, jobs):
        """Submit jobs [(queue, descriptor)], wait until each shows its header at an engine and
        a random 1,000 to 3,000 aclk cycles more, and write CTRL.ABORT: every one must still be
        running then, and ends ST_ABORTED with its output buffer untouched."""
        env = self.env
        drv = env.driver
        since = self.mon.mark()
        exps = [self.write_job(q, desc) for q, desc in jobs]
        for q in sorted({q for q, _ in jobs}):
            await drv.doorbell(q)
        what = "both job headers" if len(exps) == 2 else "the job header"
        await self.wait_for(lambda: all(self.mon.header_of(e.queue, e.sq_index, since)
                                        for e in exps), 20_000, f"{what} at engines")
        await ClockCycles(env.clk, env.rng.randint(1000, 3000))
        still_running = [e for e in exps if e.sq_index in self.model.queues[e.queue].outstanding]
        self.require(len(still_running) == len(exps), "a job finished before the abort: the "
                     "test aborts nothing")
        for exp in exps:
            env.mem.revoke_write(("dst", exp.queue, exp.sq_index))
            self.expect_aborted(exp)
        await env.csr.write(HceRegs.CTRL, HceRegs.CTRL_ENABLE | HceRegs.CTRL_ABORT)
        await drv.wait_all(max_idle=60_000)
        for exp in exps:
            size = exp.desc.out_len or self.env.gen.seq_view(exp.desc).spec.n
            got = env.mem.read(exp.desc.dst_addr, size)
            self.require(got == bytes([FILL]) * size, f"q{exp.queue}[{exp.sq_index}]: the "
                         f"output buffer of the aborted job was written: {got.hex()}")
        ctrl = await env.csr.read(HceRegs.CTRL)
        self.require(ctrl == HceRegs.CTRL_ENABLE, f"CTRL reads 0x{ctrl:x} after the abort, "
                     f"expected ENABLE only (ABORT self-clears)")

    async def seq_body(self):
        env = self.env
        cfg = env.cfg
        await self.prepare(latency=(0, 20), backpressure=0.05, ring_log2=3)
        q_second = 1 % cfg.num_queues
        first, second = self._jobs()
        jobs = [(0, first), (q_second, second)]
        if cfg.num_cores >= len(jobs):
            await self._abort_running(jobs)
        else:
            for job in jobs:
                await self._abort_running([job])
        first, second = self._jobs()
        await self.submit_all({0: [first], q_second: [second]}, max_idle=self.rerun_idle)
        await env.driver.check_and_clear_irqs()
        self.report(f"{self.get_type_name()} ({cfg.name}): {env.cpl_sb.summary()}")
