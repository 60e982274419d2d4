"""Single- and double-bit errors in the node stack, through the RAS injection registers.

The injection register of the node stack (INJ_STACK, doc/ras.rst, "Injection": ARM, ON_READ,
DOUBLE, BIT0, BIT1, DONE) is armed for the next read of any core's stack, with the stack
scrubber off (SCRUB_CTRL) so that the injection lands on a read of the tree job; each tree job
runs alone among the tree jobs (hash and chain jobs, which do not use the stack, run on the
other queues meanwhile):

* one flipped data bit: corrected, the tree job ends ST_OK with the model's root, CNT_STACK.CORR
  counts one more;
* two flipped bits: the tree job ends ST_ECC_STACK with no output (programming model, "Chain
  and tree checks" and "Error statuses"), its record's detail word names the node stack
  (source 6) and an uncorrectable error (class 2), CNT_STACK.UNCORR counts one more; every
  other job finishes correctly, and a tree job after it runs correctly.

INJ_STACK.DONE must read 1 after each injected job: an injection that was not applied is a
failure, not a pass.
"""

from cocotb.triggers import ClockCycles

import hce_queue_model as qm
import hce_seq_model as sm
from tc_chain_base import CNT_STACK, INJ_STACK, HceSeqTestBase

ERR_SRC_STACK = 6


class HceTreeEccTest(HceSeqTestBase):
    """Node stack ECC: correction and the poisoned tree job."""

    max_cycles = 130_000

    async def _injected_tree(self, double):
        env = self.env
        rng = env.rng
        before = await env.csr.read(CNT_STACK)
        await self.arm_read_injection(INJ_STACK, double)
        tree = env.gen.random_tree_job(qm.MODE_SHA256, rng.randint(40, 120), cfg=env.cfg,
                                       n=rng.choice([16, 32]))
        others = {q: [env.gen.random_hash_job(qm.HASH_MODES, max_len=1500),
                      env.gen.random_chain_job(rng.choice(sm.SEQ_MODES),
                                               steps=rng.randint(1, 10))]
                  for q in range(1, env.cfg.num_queues)}
        exp = self.write_job(0, tree)
        if double:
            env.mem.revoke_write(("dst", 0, exp.sq_index))
            exp.status = qm.ST_ECC_STACK
            exp.out_bytes = 0
            exp.output = b""
            exp.irq = True
        seen = []
        env.driver.record_listeners.append(
            lambda q, rec, cycle: seen.append(rec) if q == 0 and rec.sq_index == exp.sq_index
            else None)
        await env.driver.doorbell(0)
        await self.submit_all(others)
        env.driver.record_listeners.pop()
        await ClockCycles(env.clk, 20)
        await self.check_injection(INJ_STACK, CNT_STACK, before, double, "node stack")
        if double and seen:
            self.check_detail(seen[0], ERR_SRC_STACK, "ST_ECC_STACK")

    async def seq_body(self):
        env = self.env
        await self.prepare(latency=(0, 20), backpressure=0.05, ring_log2=3)
        await self.scrub_off()
        await self._injected_tree(double=False)
        await self._injected_tree(double=True)
        after = env.gen.random_tree_job(qm.MODE_SHA256, 64, cfg=env.cfg)
        await self.submit_all({0: [after]})
        await env.driver.check_and_clear_irqs()
        self.report(f"{self.get_type_name()} ({env.cfg.name}): {env.cpl_sb.summary()}")
