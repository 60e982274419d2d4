"""Completion records as software that polls the phase bit sees them, under write backpressure.

The programming guide lets software poll a record's phase bit instead of CQ_TAIL, so a record
must never be readable with its phase flipped and other bytes still old. The write memory
makes every beat visible as soon as it is matched to its address (`beat_visible`: AXI gives
another reader no order among the beats of a burst before the burst's response), write
responses come 0 to 40 cycles after the last beat, and AW, W and B stall often. On every
queue, short random hash jobs fill rings of four records, so each ring is passed many times
and both phase polarities occur. HcePhasePoller reads each record the moment its phase flips;
every record it reads must equal, byte for byte, the whole record that the driver takes once
all 16 bytes are written (and that the completion scoreboard checks against the queue model).
A record written in one two-beat burst with the phase in its first beat (a 64-bit bus) fails
here.
"""

import hce_queue_model as qm
from hce_phase_poller import HcePhasePoller
from hce_test_base import HceBaseTest

RING_LOG2 = 2
JOBS_PER_QUEUE = 16


class HceCplAtomicTest(HceBaseTest):
    """Every record read at its phase flip is whole."""

    max_cycles = 400_000

    async def body(self):
        env = self.env
        cfg = env.cfg
        name = self.get_type_name()
        poller = HcePhasePoller(env)
        env.wr.beat_visible = True
        env.set_latency(read=(0, 20), write=(0, 30), write_resp=(0, 40))
        env.set_backpressure(0.05, max_run=4, aw=0.3, w=0.4, b=0.3)
        await self.setup_queues(sq_log2=3, cq_log2=RING_LOG2)
        per_queue = JOBS_PER_QUEUE if cfg.num_queues > 2 else 2 * JOBS_PER_QUEUE
        jobs = {q: [env.gen.random_hash_job(qm.HASH_MODES, max_len=300)
                    for _ in range(per_queue)] for q in range(cfg.num_queues)}
        await self.run_traffic(jobs, max_gap=60)
        compared = poller.check(name)
        env.driver.errors.extend(poller.errors)
        self.report(f"{name} ({cfg.name}): {env.cpl_sb.summary()}, {compared} records read at "
                    f"their phase flip, {len(poller.errors)} of them not whole")
        if compared < per_queue * cfg.num_queues:
            env.driver.errors.append(f"{name}: only {compared} records read by phase")
