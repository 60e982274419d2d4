"""Random tree jobs on every queue against the sequencer model.

Tree jobs of SHA-256, SHA-512 and SHAKE256 in the plain form (programming model, "Chain and
tree jobs"; the XMSS form: tc_tree_xmss), with 2 to 300 leaves (powers of two, one more and one
less than a power of two, odd counts whose levels carry their last node up, and random
counts), random
templates, height and node index fields of 0 to 4 bytes at random non-overlapping offsets,
random children offsets, index base, hgt_child, n and prefix, output length 0 or n, exactly
the spill area the job needs, and SHA-256 trees both split across the two lanes and kept in
one lane by FLAG_NO_PAIR; mixed with OP_HASH jobs on every queue at once, with random memory
latency and AXI backpressure. Records and roots come from the sequencer model; any spill
writes and refill reads must be the model's transfers.
"""

import hce_queue_model as qm
import hce_seq_model as sm
from tc_chain_base import HceSeqTestBase


class HceTreeRandomTest(HceSeqTestBase):
    """Random plain-form tree jobs, every mode, every queue."""

    max_cycles = 540_000
    forms = [(mode, False) for mode in sm.SEQ_MODES]

    async def seq_body(self):
        env = self.env
        cfg = env.cfg
        gen = env.gen
        rng = env.rng
        await self.prepare(latency=(0, 30), backpressure=0.1, ring_log2=4)
        per_queue = 3 if cfg.num_queues > 2 else 8
        sizes = [2, 3, 4, 5, 7, 8, 9, 15, 16, 17, 31, 33, 64, 100, 127, 128, 129, 255, 256, 300]
        forms = self.forms
        jobs = {q: [] for q in range(cfg.num_queues)}
        count = 0
        for q in range(cfg.num_queues):
            for _ in range(per_queue):
                mode, xmss = forms[count % len(forms)]
                leaves = sizes[count % len(sizes)] if rng.random() < 0.7 else \
                    rng.randint(2, 300)
                count += 1
                flags = 1 << qm.FLAG_NO_PAIR if mode == sm.MODE_SHA256 and \
                    rng.random() < 0.3 else 0
                jobs[q].append(gen.random_tree_job(mode, leaves, xmss, flags=flags, cfg=cfg))
            jobs[q].append(gen.random_hash_job(qm.HASH_MODES, max_len=600))
            rng.shuffle(jobs[q])
        _, exps = await self.submit_all(jobs)
        trees = [e for e in exps if e.desc.opcode == qm.OP_TREE]
        bad = [e for e in trees if self.model.seq_results[(e.queue, e.sq_index)].status
               != qm.ST_OK]
        self.require(not bad, f"{len(bad)} of the generated tree jobs are not valid by the "
                     f"model: the generator is wrong")
        for exp in trees:
            self.check_spill(exp)
        nodes = sum(self.model.seq_results[(e.queue, e.sq_index)].nodes for e in trees)
        self.report(f"{self.get_type_name()} ({cfg.name}): {len(trees)} tree jobs, {nodes} "
                    f"nodes; {env.cpl_sb.summary()}, {env.digest_sb.checked} hash digests "
                    f"checked")
