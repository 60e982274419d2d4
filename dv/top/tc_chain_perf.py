"""Chain throughput target: 16 SHA-256 chains of 15 steps with a cached midstate.

The specification's workload for `top_chain_16x15_eclk` (doc/seq.rst, "Cycle budgets"): 16
SHA-256 chain jobs of 15 steps, SLH-DSA's F with n = 16 (FIPS 205, section 11.2.1): the prefix
PK.seed || toByte(0, 48) as one block from memory (SEQ_PRE_MEM, the cached midstate), the
38-byte template ADRS^c || X with the hash address (step counter, 4 bytes) at 18, the chain
address (chain index, 4 bytes) at 14 and the chain value at 22. Two jobs per queue on the eight
queues of Datacenter-RoT, all written before any doorbell, 20-cycle memory, no backpressure.
The figure is the eclk cycles from the first doorbell write to the last completion record
(`PERF top_chain_16x15_eclk <cycles> eclk_cycles limit 2500`, failing above the limit); the
share of SHA-256 lane-blocks that ran with both lanes busy is printed as
`PERF top_chain_pairing_rate <percent> percent limit none`. Every output comes from the
sequencer model.
"""

import hce_queue_model as qm
import hce_seq_model as sm
from tc_chain_base import HceSeqTestBase

LIMIT = 2500
CHAINS = 16
STEPS = 15
N = 16
ACLK_PER_ECLK = 2.5 / 2.0


class HceChainPerfTest(HceSeqTestBase):
    """top_chain_16x15_eclk and top_chain_pairing_rate."""

    max_cycles = 20_000

    def _chain(self, index):
        gen = self.env.gen
        rng = gen.rng
        pk_seed = rng.randbytes(N)
        spec = sm.ChainSpec(tmpl_len=22 + N, n=N, cv_off=22, step_count=STEPS, ctr_off=18,
                            ctr_bytes=4, cidx_off=14, cidx_bytes=4, cidx_val=index,
                            start_ctr=0, pre_src=sm.SEQ_PRE_MEM)
        adrs = rng.randbytes(14) + bytes(8)
        return gen.seq_job(qm.OP_CHAIN, qm.MODE_SHA256, spec, rng.randbytes(N),
                           adrs + bytes(N), pk_seed + bytes(64 - N))

    async def seq_body(self):
        env = self.env
        cfg = env.cfg
        await self.prepare(latency=(20, 20), backpressure=0, ring_log2=3)
        env.set_latency(read=(20, 20), write=(0, 0), write_resp=(20, 20))
        jobs = {q: [] for q in range(cfg.num_queues)}
        for i in range(CHAINS):
            jobs[i % cfg.num_queues].append(self._chain(i))
        since = self.mon.mark()
        start, exps = await self.submit_all(jobs)
        last = max(cycle for cycle, _, _ in env.driver.records)
        eclk = last / ACLK_PER_ECLK - start
        rate, total, paired = self.lane_rate(since)
        ok = sum(1 for e in exps if e.status == qm.ST_OK)
        self.report(f"{self.get_type_name()} ({cfg.name}): {ok} of {len(exps)} chains ST_OK by "
                    f"the model; {total} SHA-256 lane-blocks, {paired} paired; "
                    f"{env.cpl_sb.summary()}")
        self.require_all_ok()
        self.report(f"PERF top_chain_pairing_rate {rate:.2f} percent limit none")
        self.perf("top_chain_16x15_eclk", eclk, "eclk_cycles", LIMIT, at_least=False)
