"""FENCE in one queue while the other queues keep completing.

Queue 0 gets long SHA-256 jobs (8 KiB; three on Datacenter-RoT, one on Secure-boot), then a
short job with FLAG_FENCE, then one more short job, in one doorbell. Meanwhile every other
queue gets short SHA-224/256 jobs in random batches with random gaps. The programming model
says a FENCE descriptor waits until every earlier job of its queue has completed; the
architecture specification adds that it holds only its own queue, while other queues' jobs
are dispatched ("Pairing (dispatcher)").

Checked: the fenced job's header reaches an engine only after the engine status of every
earlier job of queue 0; the job after it starts after it (submission order); at least
MIN_OTHER records of other queues are written between queue 0's doorbell and the fenced job's
start; every digest (hashlib) and record (queue model).
"""

import cocotb

import hce_queue_model as qm
from hce_pair_test_base import HcePairTestBase
from hce_tb_clock import ACLK_PERIOD_PS, ECLK_PERIOD_PS

FENCE = 1 << qm.FLAG_FENCE
LONG_BYTES = 8192
SHA256_FAMILY = (qm.MODE_SHA224, qm.MODE_SHA256)


class HceFenceTest(HcePairTestBase):
    """A fenced queue waits; the others do not."""

    max_cycles = 52_000

    async def pair_body(self):
        env = self.env
        drv = env.driver
        rng = env.rng
        gen = env.gen
        await self.prepare(latency=(0, 20), backpressure=0.05, ring_log2=4)
        nq = env.cfg.num_queues
        many = nq > 2
        # Secure-boot's one core runs queue 0's long job: only its other lane serves the
        # other queue meanwhile.
        min_other = 8 if many else 1
        since = self.mon.mark()
        descs = [gen.hash_job(qm.MODE_SHA256, LONG_BYTES) for _ in range(3 if many else 1)]
        descs.append(gen.hash_job(qm.MODE_SHA256, rng.randint(0, 200), flags=FENCE))
        descs.append(gen.hash_job(qm.MODE_SHA224, rng.randint(0, 200)))
        others = {q: [gen.random_hash_job(SHA256_FAMILY, max_len=300)
                      for _ in range(6 if many else 12)] for q in range(1, nq)}
        traffic = cocotb.start_soon(self.run_traffic(others, max_batch=2, max_gap=150))
        rung = drv.now()
        exps = await drv.submit(0, descs)
        await traffic
        await drv.wait_all(max_idle=20_000)
        *earlier, fenced, after = exps
        hdr = self.mon.header_of(0, fenced.sq_index, since)
        nxt = self.mon.header_of(0, after.sq_index, since)
        done = [s for s in self.mon.statuses
                if s.queue == 0 and s.sq_index in {e.sq_index for e in earlier}]
        if hdr is None or nxt is None or len(done) != len(earlier):
            raise AssertionError(f"queue 0: header of the fenced job {hdr}, of the next job "
                                 f"{nxt}, {len(done)} of {len(earlier)} earlier statuses seen")
        last_done = max(s.cycle for s in done)
        self.require(hdr.cycle > last_done,
                     f"the fenced job started at eclk cycle {hdr.cycle}, before the last "
                     f"earlier job of its queue ended at {last_done}")
        self.require(nxt.cycle >= hdr.cycle, f"the job after the fenced one started at eclk "
                                              f"cycle {nxt.cycle}, before it ({hdr.cycle})")
        start_aclk = hdr.cycle * ECLK_PERIOD_PS // ACLK_PERIOD_PS
        during = sum(1 for cycle, q, _ in drv.records if q != 0 and rung <= cycle < start_aclk)
        self.require(during >= min_other,
                     f"{during} records of other queues were written while the fenced queue "
                     f"waited (aclk cycles {rung} to {start_aclk}), at least {min_other} "
                     f"expected")
        self.report(f"{self.get_type_name()} ({env.cfg.name}): fenced job waited from aclk "
                    f"cycle {rung} to {start_aclk}, {during} other-queue records meanwhile; "
                    f"{env.cpl_sb.summary()}, {env.digest_sb.checked} digests checked")
