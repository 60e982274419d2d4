"""Paired SHA-256 chain jobs whose outputs drain slowly: one job's output at a time.

Sequencer microarchitecture ("Pairing": two SHA-256 chain jobs share one core's two lanes,
and output and status go one job at a time) and dispatcher microarchitecture ("Retire path,
per core": the engine returns one job lane's beats contiguously, followed by its status). A
lane whose job ends while the other lane's output is still going must wait for that output
and its status, whichever lane it is.

Forty-eight SHA-256 chain jobs (24 in Datacenter-RoT) of 1 to 3 steps shared out over the
queues (plain form, random templates and prefixes, pairing allowed), with short memory latency,
so that the two lanes' jobs end one or two passes apart, and the W channel stalled most of the
time (each cycle, with probability W_STALL, a stall of 1 to W_STALL_RUN cycles: about one beat
in 150 aclk cycles, slower than the jobs make output), so that the write side fills and the
engine's output moves a beat at a time: a job's two to four output beats then take several
passes of the core, and the other lane's job ends during them. (With one beat in 30 cycles the
write side kept up and the engine's output was stalled in one cycle of the whole run.) Every
record and output comes from the sequencer model, and the handshake checker bound on the
bridge's return FIFO, which takes the engine's output, watches each beat: a chain output mixed
with the other lane's, or a beat changed while stalled, is reported.
"""

import hce_seq_model as sm
from tc_chain_base import HceSeqTestBase

# Chain jobs in all, shared out over the queues: 24 per queue in Secure-boot; 24 in all (3 per
# queue) in Datacenter-RoT, whose chain group runs near its simulation's cycle budget.
JOBS = {"secure_boot": 48, "datacenter_rot": 24}
W_STALL = 0.97
W_STALL_RUN = 8


class HceChainOutputLockTest(HceSeqTestBase):
    """Paired short SHA-256 chains, their outputs drained a beat at a time."""

    max_cycles = 200_000

    async def seq_body(self):
        env = self.env
        cfg = env.cfg
        rng = env.rng
        await self.prepare(latency=(0, 10), backpressure=0.0, ring_log2=5)
        env.set_backpressure(0.0, max_run=W_STALL_RUN, w=W_STALL)
        jobs = {q: [env.gen.random_chain_job(sm.MODE_SHA256, False, steps=rng.randint(1, 3))
                    for _ in range(JOBS[cfg.name] // cfg.num_queues)]
                for q in range(cfg.num_queues)}
        await self.submit_all(jobs)
        self.report(f"{self.get_type_name()} ({cfg.name}): {env.cpl_sb.summary()}")
