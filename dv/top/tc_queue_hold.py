"""A fenced queue with many followers and a context-stalled queue; the other queues go on.

Queue 0 gets two long SHA-256 jobs (8 KiB), then a short job with FLAG_FENCE and many short
followers, in one doorbell. Queue 1 gets one SHA-256 session on one context slot: OP_INIT and
three OP_UPDATE parts of 8 KiB, then short OP_UPDATE parts and OP_FINAL, in one doorbell: its
later parts wait for the slot, which only the session's earlier parts in flight hold. Every
other queue gets short SHA-224/256 and SHA3-256 jobs in random batches with random gaps.

Programming model: a FENCE descriptor waits until every earlier job of its queue has
completed, and a part waits for its slot; the architecture specification ("Pairing
(dispatcher)") says a waiting job holds only its own queue. So the followers of the fenced job
and the session's waiting parts must not stop the other queues: at least MIN_OTHER records of
queues 2 and up must be written while the fenced job waits (from queue 0's doorbell to the
fenced job's header at an engine) and at least MIN_OTHER while the session's last part waits
(from queue 1's doorbell to the header of its OP_FINAL). Checked as well: the fenced job's
header comes after the status of every earlier job of queue 0; every digest (hashlib) and
record (queue and context models).
"""

import cocotb

import hce_queue_model as qm
from hce_pair_test_base import HcePairTestBase
from hce_tb_clock import ACLK_PERIOD_PS, ECLK_PERIOD_PS

FENCE = 1 << qm.FLAG_FENCE
LONG_BYTES = 8192
FOLLOWERS = 12
SESSION_SLOT = 3
LONG_PARTS = 3
SHORT_PARTS = 6
OTHERS_PER_QUEUE = 8
MIN_OTHER = 8
OTHER_MODES = (qm.MODE_SHA224, qm.MODE_SHA256, qm.MODE_SHA3_256)


class HceQueueHoldTest(HcePairTestBase):
    """Waiting queues hold only themselves."""

    max_cycles = 400_000

    def _others_between(self, start_aclk, end_aclk):
        return sum(1 for cycle, q, _ in self.env.driver.records
                   if q >= 2 and start_aclk <= cycle < end_aclk)

    async def pair_body(self):
        env = self.env
        drv = env.driver
        gen = env.gen
        rng = env.rng
        nq = env.cfg.num_queues
        await self.prepare(latency=(0, 20), backpressure=0.05, ring_log2=5)
        since = self.mon.mark()
        fenced_run = [gen.hash_job(qm.MODE_SHA256, LONG_BYTES) for _ in range(2)]
        fenced_run.append(gen.hash_job(qm.MODE_SHA256, rng.randint(0, 200), flags=FENCE))
        fenced_run += [gen.hash_job(rng.choice(OTHER_MODES), rng.randint(0, 200))
                       for _ in range(FOLLOWERS)]
        session = [gen.session_part(qm.OP_INIT, qm.MODE_SHA256, SESSION_SLOT,
                                    rng.randbytes(LONG_BYTES))]
        session += [gen.session_part(qm.OP_UPDATE, qm.MODE_SHA256, SESSION_SLOT,
                                     rng.randbytes(LONG_BYTES)) for _ in range(LONG_PARTS)]
        session += [gen.session_part(qm.OP_UPDATE, qm.MODE_SHA256, SESSION_SLOT,
                                     rng.randbytes(rng.randint(0, 300)))
                    for _ in range(SHORT_PARTS)]
        session.append(gen.session_part(qm.OP_FINAL, qm.MODE_SHA256, SESSION_SLOT))
        others = {q: [gen.random_hash_job(OTHER_MODES, max_len=300)
                      for _ in range(OTHERS_PER_QUEUE)] for q in range(2, nq)}
        traffic = cocotb.start_soon(self.run_traffic(others, max_batch=2, max_gap=300))
        rung0 = drv.now()
        q0 = await drv.submit(0, fenced_run)
        rung1 = drv.now()
        q1 = await drv.submit(1, session)
        await traffic
        await drv.wait_all(max_idle=40_000)

        fenced = q0[2]
        earlier = {e.sq_index for e in q0[:2]}
        hdr = self.mon.header_of(0, fenced.sq_index, since)
        done = [s for s in self.mon.statuses if s.queue == 0 and s.sq_index in earlier]
        final = self.mon.header_of(1, q1[-1].sq_index, since)
        if hdr is None or final is None or len(done) != len(earlier):
            raise AssertionError(f"{self.get_type_name()}: header of the fenced job {hdr}, of "
                                 f"the session's OP_FINAL {final}, {len(done)} of "
                                 f"{len(earlier)} earlier statuses of queue 0 seen")
        self.require(hdr.cycle > max(s.cycle for s in done),
                     f"the fenced job started at eclk cycle {hdr.cycle}, before the last "
                     f"earlier job of its queue ended")
        fence_end = hdr.cycle * ECLK_PERIOD_PS // ACLK_PERIOD_PS
        final_end = final.cycle * ECLK_PERIOD_PS // ACLK_PERIOD_PS
        during_fence = self._others_between(rung0, fence_end)
        during_ctx = self._others_between(rung1, final_end)
        self.require(during_fence >= MIN_OTHER,
                     f"{during_fence} records of queues 2 and up while the fenced job waited "
                     f"(aclk cycles {rung0} to {fence_end}), at least {MIN_OTHER} expected")
        self.require(during_ctx >= MIN_OTHER,
                     f"{during_ctx} records of queues 2 and up while the session's parts "
                     f"waited (aclk cycles {rung1} to {final_end}), at least {MIN_OTHER} "
                     f"expected")
        self.report(f"{self.get_type_name()} ({env.cfg.name}): fenced job waited aclk "
                    f"{rung0} to {fence_end} ({during_fence} other records), session "
                    f"aclk {rung1} to {final_end} ({during_ctx} other records); "
                    f"{env.cpl_sb.summary()}, {env.digest_sb.checked} digests checked")
