"""CTRL.ABORT in the middle of a chain job (a tree job: tc_tree_abort).

A SHA-512 chain of 255 steps (about 21,700 eclk cycles of compression) and a SHA-256 chain of
255 steps run on two queues; once the pairing monitor has seen both job headers at their
engines and a random 1,000 to 3,000 further aclk cycles have passed, the test writes
CTRL.ABORT. Programming model, "Chain and tree checks" and "Abort": a running chain or
tree job ends with ST_ABORTED and no output (its output buffer is made unwritable at the
abort, so any later write there is a stray write; it must still hold its fill bytes), and
spill writes already issued complete into the scratch area. Then the same kinds of job run
again and must finish correctly: nothing of the aborted jobs is left in the engines.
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

    def _jobs(self):
        """The two long jobs, for queue 0 and queue 1."""
        gen = self.env.gen
        return (gen.random_chain_job(qm.MODE_SHA512, steps=255, pre_choices=[sm.SEQ_PRE_MEM]),
                gen.random_chain_job(qm.MODE_SHA256, steps=255, pre_choices=[sm.SEQ_PRE_MEM]))

    async def seq_body(self):
        env = self.env
        cfg = env.cfg
        drv = env.driver
        await self.prepare(latency=(0, 20), backpressure=0.05, ring_log2=3)
        first, second = self._jobs()
        q_second = 1 % cfg.num_queues
        since = self.mon.mark()
        exps = [self.write_job(0, first), self.write_job(q_second, second)]
        for q in sorted({0, q_second}):
            await drv.doorbell(q)
        await self.wait_for(lambda: all(self.mon.header_of(e.queue, e.sq_index, since)
                                        for e in exps), 20_000, "both job headers at engines")
        await ClockCycles(env.clk, env.rng.randint(1000, 3000))
        still_running = [e for e in exps if e.sq_index in self.model.queues[e.queue].outstanding]
        self.require(len(still_running) == 2, "a job finished before the abort: the test "
                     "aborts nothing")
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
        first, second = self._jobs()
        await self.submit_all({0: [first], q_second: [second]}, max_idle=100_000)
        await drv.check_and_clear_irqs()
        self.report(f"{self.get_type_name()} ({cfg.name}): {env.cpl_sb.summary()}")
