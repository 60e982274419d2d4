"""Back-to-back MAC jobs on one queue: cycles from the doorbell to the last record.

Key store microarchitecture ("Users": an engine is granted a key request while its user
register and one of its retiring registers are free; each retiring register holds a job from
its end in the engine until its record is written). N_JOBS HMAC-SHA-256 jobs of MSG_BYTES
bytes each, with one key slot, are written into queue 0's ring and announced by one doorbell;
the memory answers every read burst and every write response MEMORY_CYCLES aclk cycles late
and nothing else stalls. The figure is the number of aclk cycles from the doorbell's SQ_TAIL
write to the last record in memory, reported as
`PERF top_mac_b2b_cycles <cycles> aclk_cycles limit none` (no specification limit). At
Secure-boot every job runs on the one engine: a job's key request waits until the previous
job has left the engine (one user register), and for a record only where both of the
engine's retiring registers hold jobs whose records are not yet written; at Datacenter-RoT the
jobs spread over the four engines. Every MAC is checked against the standard library's hmac by
the digest scoreboard and the queue model.
"""

import hce_key_model as km
import hce_queue_model as qm
from hce_key_test_base import HceKeyTestBase
from hce_tb_clock import HceTbClock

N_JOBS = 16
MSG_BYTES = 64
MEMORY_CYCLES = 20
SLOT = 0


class HceKeyMacB2bTest(HceKeyTestBase):
    """Doorbell to last record of back-to-back HMAC-SHA-256 jobs on one queue."""

    max_cycles = 60_000

    async def body(self):
        env = self.env
        name = self.get_type_name()
        drv = env.driver
        self.start_keys()
        env.set_backpressure(0)
        env.set_latency(read=(MEMORY_CYCLES, MEMORY_CYCLES),
                        write_resp=(MEMORY_CYCLES, MEMORY_CYCLES))
        await self.setup_queues(queues=[0], sq_log2=5, cq_log2=5)
        key = self.random_key(32)
        self.expect("load", await self.load(SLOT, key, km.policy_word((qm.MODE_SHA256,), ())),
                    0)
        descs = [self.mac_desc(qm.MODE_SHA256, SLOT, MSG_BYTES, 0) for _ in range(N_JOBS)]
        first = len(drv.records)
        start = HceTbClock.cycle()
        await drv.submit(0, descs)
        await drv.wait_all(max_idle=20_000)
        cycles = max(cycle for cycle, _, _ in drv.records[first:]) - start
        statuses = {rec.status for _, _, rec in drv.records[first:]}
        if statuses != {qm.ST_OK}:
            drv.errors.append(f"{name}: statuses {statuses}, expected ST_OK only")
        self.report(f"{name} ({env.cfg.name}): {N_JOBS} HMAC-SHA-256 jobs of {MSG_BYTES} bytes "
                    f"on queue 0, {MEMORY_CYCLES}-cycle memory: {cycles} aclk cycles from the "
                    f"doorbell to the last record ({cycles / N_JOBS:.1f} per job); "
                    f"{env.cpl_sb.summary()}")
        self.report(f"PERF top_mac_b2b_cycles {cycles} aclk_cycles limit none")
