"""One lane busy with a long job; the other cores keep running short jobs.

Queue 0 gets one SHAKE128 job of LONG_BYTES (its read runs at the core's pace for the whole
job, one 168-byte rate block per Keccak-f permutation). 256 KiB (about 1,560 blocks, some
55,000 aclk cycles) is used rather than 1 MiB: a stream of 1 MiB takes at least 164,000 aclk
cycles to cross the engine's one-word-per-eclk lane port, which a loaded machine does not
simulate within the simulation's wall-clock limit, and the stall shown here does not depend
on the length (a stalled issue stage waits for the long read's last burst request). Once its header has reached an engine, every other queue gets short
cSHAKE128 jobs with N and S (two read commands each) in one batch. The dispatcher keeps up to
two jobs per core lane in flight (dispatcher microarchitecture, "Core and lane choice"), so
one short job may go behind the long one on its core and wait for it there; every other
short job runs on the other cores. The architecture specification's dispatcher assigns jobs
to cores independently ("Pairing (dispatcher)", "Core and lane choice"): a lane busy with a
long read must not hold the issue of jobs to other cores.

Checked: every short job that ran on another core than the long job completed before a
quarter of the long job's run had passed (a stalled issue stage holds them until the long
read is nearly done); every digest (hashlib) and record (queue model). Printed, with no limit
in the specification: the other cores' busy share while the short jobs ran, as
`PERF top_lane_stall_other_busy <percent> % limit none`.
"""

import hce_queue_model as qm
from hce_pair_test_base import HcePairTestBase
from hce_tb_clock import ACLK_PERIOD_PS, ECLK_PERIOD_PS

LONG_BYTES = 256 << 10
SHORT_PER_QUEUE = 6
SHORT_MAX_BYTES = 300
# Share of the long job's run within which every short job on another core must complete.
SHORT_SHARE = 0.25


class HceLaneStallTest(HcePairTestBase):
    """A long job on one lane does not stop issue to the other cores."""

    max_cycles = 150_000

    def _busy(self, core, start, end, since):
        """eclk cycles within [start, end) in which `core` ran a job: a job runs from its
        header, or from the previous status of its core if that came later, to its status."""
        ends = {(s.queue, s.sq_index): s.cycle for s in self.mon.statuses[since[1]:]
                if s.core == core}
        busy = 0
        last = start
        for hdr in self.mon.headers[since[0]:]:
            end_job = ends.get((hdr.queue, hdr.sq_index))
            if hdr.core != core or end_job is None:
                continue
            lo = max(hdr.cycle, last, start)
            hi = min(end_job, end)
            busy += max(0, hi - lo)
            last = max(last, end_job)
        return busy

    async def pair_body(self):
        env = self.env
        drv = env.driver
        gen = env.gen
        rng = env.rng
        nq = env.cfg.num_queues
        await self.prepare(latency=(0, 20), backpressure=0.0, ring_log2=4)
        since = self.mon.mark()
        [long_exp] = await drv.submit(0, [gen.hash_job(qm.MODE_SHAKE128, LONG_BYTES,
                                                       out_len=32)])
        await self.wait_for(lambda: self.mon.header_of(0, long_exp.sq_index, since) is not None,
                            20_000, "the long job's header")
        long_hdr = self.mon.header_of(0, long_exp.sq_index, since)
        shorts = []
        for q in range(1, nq):
            descs = [gen.hash_job(qm.MODE_CSHAKE128, rng.randint(0, SHORT_MAX_BYTES),
                                  out_len=32, n_len=rng.randint(1, 8), s_len=rng.randint(1, 40))
                     for _ in range(SHORT_PER_QUEUE)]
            shorts += await drv.submit(q, descs)
        await drv.wait_all(max_idle=100_000)
        long_end = [s for s in self.mon.statuses[since[1]:]
                    if (s.queue, s.sq_index) == (0, long_exp.sq_index)]
        heads = {(h.queue, h.sq_index): h for h in self.mon.headers[since[0]:]}
        ends = {(s.queue, s.sq_index): s.cycle for s in self.mon.statuses[since[1]:]}
        if not long_end or any((e.queue, e.sq_index) not in heads or
                               (e.queue, e.sq_index) not in ends for e in shorts):
            raise AssertionError(f"{self.get_type_name()}: a header or status of the long job "
                                 f"or of a short job was not observed")
        run = long_end[0].cycle - long_hdr.cycle
        limit = long_hdr.cycle + int(run * SHORT_SHARE)
        others = [e for e in shorts if heads[(e.queue, e.sq_index)].core != long_hdr.core]
        late = [e for e in others if ends[(e.queue, e.sq_index)] > limit]
        self.require(not late,
                     f"{len(late)} of {len(others)} short jobs on other cores than the long "
                     f"job's core {long_hdr.core} completed after eclk cycle {limit} (a "
                     f"quarter of the long job's run, {long_hdr.cycle} to {long_end[0].cycle}): "
                     f"first q{late[0].queue}[{late[0].sq_index}]" if late else "")
        first = min(heads[(e.queue, e.sq_index)].cycle for e in shorts)
        last = max(ends[(e.queue, e.sq_index)] for e in others) if others else first
        cores = [c for c in range(env.cfg.num_cores) if c != long_hdr.core]
        span = max(1, last - first)
        busy = sum(self._busy(c, first, last, since) for c in cores)
        share = 100.0 * busy / (span * max(1, len(cores)))
        self.report(f"PERF top_lane_stall_other_busy {share:.1f} % limit none")
        self.report(f"{self.get_type_name()} ({env.cfg.name}): long job on core "
                    f"{long_hdr.core}, eclk cycles {long_hdr.cycle} to {long_end[0].cycle} "
                    f"(aclk {long_hdr.cycle * ECLK_PERIOD_PS // ACLK_PERIOD_PS} to "
                    f"{long_end[0].cycle * ECLK_PERIOD_PS // ACLK_PERIOD_PS}); "
                    f"{len(others)} of {len(shorts)} short jobs on other cores, the last done "
                    f"at eclk {last}; {env.cpl_sb.summary()}, {env.digest_sb.checked} digests "
                    f"checked")
