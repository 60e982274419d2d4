"""Random chain jobs on every queue against the sequencer model.

Chain jobs of SHA-256, SHA-512 and SHAKE256 in the plain form (programming model, "Chain and
tree jobs"; the XMSS form: tc_chain_xmss), each with a random template length and contents, random
counter and chain index widths and offsets that neither overlap nor run into the padding, a
random counter start (up to the last value its width holds), chain index value, n, step
count (1 to 255) and prefix (none or one block from memory), output length 0 or n, at any
buffer alignment; mixed with OP_HASH jobs, on every queue at once, with random memory latency
and AXI backpressure. Every record and every output comes from the sequencer model
(dv/model/hce_seq_model.py, itself checked against hashlib by dv/model/test_seq_model.py),
the hash jobs' digests from hashlib. A chain job that ends with any status but ST_OK fails
the test through its record.
"""

import hce_queue_model as qm
import hce_seq_model as sm
from tc_chain_base import HceSeqTestBase


class HceChainRandomTest(HceSeqTestBase):
    """Random plain-form chain jobs, every mode, every queue."""

    max_cycles = 250_000
    forms = [(mode, False) for mode in sm.SEQ_MODES]

    async def seq_body(self):
        env = self.env
        cfg = env.cfg
        gen = env.gen
        rng = env.rng
        await self.prepare(latency=(0, 30), backpressure=0.1, ring_log2=4)
        per_queue = 5 if cfg.num_queues > 2 else 12
        jobs = {q: [] for q in range(cfg.num_queues)}
        forms = self.forms
        count = 0
        for q in range(cfg.num_queues):
            for _ in range(per_queue):
                mode, xmss = forms[count % len(forms)]
                count += 1
                # Long chains are few: the rest keep the run short.
                steps = rng.choice([None, None, None, rng.randrange(1, 8)])
                jobs[q].append(gen.random_chain_job(mode, xmss, steps=steps))
            jobs[q].append(gen.random_hash_job(qm.HASH_MODES, max_len=600))
            rng.shuffle(jobs[q])
        await self.submit_all(jobs)
        chains = [r for r in self.model.seq_results.values()]
        ok = sum(1 for r in chains if r.status == qm.ST_OK)
        self.require(ok == len(chains), f"{len(chains) - ok} of the generated chain jobs are "
                     f"not valid by the model: the generator is wrong")
        steps = sum(len(r.values) - 1 for r in chains)
        self.report(f"{self.get_type_name()} ({cfg.name}): {len(chains)} chain jobs, {steps} "
                    f"steps; {env.cpl_sb.summary()}, {env.digest_sb.checked} hash digests "
                    f"checked")
