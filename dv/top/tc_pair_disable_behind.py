"""A queue disable ends only that queue's jobs: a job of another queue queued behind it in the
same engine lane completes, and a queued job of the disabled queue does not end the one in
front of it.

The programming model ("Errors, isolation and recovery") ends a job with ST_ABORTED when its
queue is disabled while it runs; a queue's disable concerns that queue's jobs only (the
architecture specification, "Abort (per lane)": it ends the jobs of that queue in the engine,
never a job of another queue behind or in front of one). Each core keeps up to two
jobs per lane in flight (dispatcher microarchitecture, "Core and lane choice"), the second one
waiting in the engine behind the first, so both cases arise in one engine lane:

* front: every core starts a 4 KiB SHA-512 job (a whole-core job, about 2,700 eclk cycles) of
  queue A, then gets a short SHA-512 job of queue B behind it; once every B header has reached
  its engine, queue A is disabled. The A jobs end with ST_ABORTED and 0 output bytes; every B
  job completes with the right digest (hashlib).
* behind: the same with the roles of the two jobs swapped: queue B (the jobs waiting behind)
  is disabled. The B jobs end with ST_ABORTED (their headers were in the engines); every A
  job completes with the right digest.

Each queue is enabled again afterwards and one more job on each must complete normally. The
queue model predicts the records; the test says which jobs are aborted from the order of the
doorbells and the engine headers seen, never from the design's results.
"""

import hce_queue_model as qm
from hce_pair_test_base import HcePairTestBase
from hce_tb_regs import HceRegs

LONG_BYTES = 4096
SHORT_BYTES = 300
QUEUE_A = 0
QUEUE_B = 1


class HcePairDisableBehindTest(HcePairTestBase):
    """Queue disable with a job of another queue in the same engine lane."""

    max_cycles = 22_000

    async def _phase(self, disable):
        env = self.env
        drv = env.driver
        cores = env.cfg.num_cores
        since = self.mon.mark()
        fronts = await drv.submit(QUEUE_A, [env.gen.hash_job(qm.MODE_SHA512, LONG_BYTES)
                                            for _ in range(cores)])
        await self.wait_for(lambda: all(self.mon.header_of(e.queue, e.sq_index, since)
                                        for e in fronts),
                            20_000, f"the {cores} long jobs of queue {QUEUE_A} on the engines")
        behinds = await drv.submit(QUEUE_B, [env.gen.hash_job(qm.MODE_SHA512, SHORT_BYTES)
                                             for _ in range(cores)])
        await self.wait_for(lambda: all(self.mon.header_of(e.queue, e.sq_index, since)
                                        for e in behinds),
                            20_000, f"the {cores} short jobs of queue {QUEUE_B} on the engines")
        # Every long job is still running: none of its statuses has been seen.
        done = {(s.queue, s.sq_index) for s in self.mon.statuses}
        running = [e for e in fronts if (e.queue, e.sq_index) not in done]
        self.require(len(running) == len(fronts),
                     f"{len(fronts) - len(running)} long jobs ended before the disable: the "
                     f"case did not run")
        victims = fronts if disable == QUEUE_A else behinds
        for exp in victims:
            if (exp.queue, exp.sq_index) not in done:
                self.expect_aborted(exp)
        await env.csr.qwrite(disable, HceRegs.QCTRL, HceRegs.qctrl_value(enable=False))
        await drv.wait_all(max_idle=20_000)
        await env.csr.qwrite(disable, HceRegs.QCTRL, HceRegs.qctrl_value())
        return len(victims)

    async def pair_body(self):
        env = self.env
        drv = env.driver
        await self.prepare(latency=(0, 20), backpressure=0, ring_log2=4)
        front = await self._phase(QUEUE_A)
        behind = await self._phase(QUEUE_B)
        for q in (QUEUE_A, QUEUE_B):
            await drv.submit(q, [env.gen.hash_job(qm.MODE_SHA256, env.rng.randint(0, 500))])
        await drv.wait_all(max_idle=20_000)
        self.report(f"{self.get_type_name()} ({env.cfg.name}): {front} running jobs ended by "
                    f"their queue's disable with another queue's job behind them, {behind} "
                    f"queued jobs ended by theirs with another queue's job in front; "
                    f"{env.cpl_sb.summary()}, {env.digest_sb.checked} digests checked")
