"""Tree throughput target: one 4,096-leaf SHA-256 tree, eclk cycles per node.

The specification's workload for `top_tree_sha256_eclk_per_node` (doc/seq.rst, "Cycle
budgets"): one SHA-256 tree job of 4,096 leaves with n = 16, SLH-DSA's H (FIPS 205, section
11.2.1): the prefix PK.seed || toByte(0, 48) as one block from memory (SEQ_PRE_MEM, the cached
midstate), the 54-byte template ADRS^c || left || right (one block per node) with the tree
height at 14 and the tree index at 18 (4 bytes each), the children at 22 and 38; on
Datacenter-RoT with every other queue idle, 20-cycle memory and no backpressure. The figure is
the eclk cycles from the doorbell write to the completion record divided by 4,095
(`PERF top_tree_sha256_eclk_per_node <cycles> eclk_cycles limit 40`, failing above the
limit). The share of SHA-256 lane-blocks of the job that ran with both lanes busy is printed
as `PERF top_tree_pairing_rate <percent> percent limit none`, beside the model's figure for
the job. The root comes from the sequencer model.
"""

import hce_queue_model as qm
import hce_seq_model as sm
from tc_chain_base import HceSeqTestBase

LIMIT = 40
LEAVES = 4096
N = 16
ACLK_PER_ECLK = 2.5 / 2.0


class HceTreePerfTest(HceSeqTestBase):
    """top_tree_sha256_eclk_per_node and top_tree_pairing_rate."""

    # A run at the specification's limit takes 40 x 4,095 eclk cycles (204,750 aclk) after
    # the doorbell; the watchdog ends a hang 10 % after that.
    max_cycles = 230_000

    async def seq_body(self):
        env = self.env
        gen = env.gen
        rng = env.rng
        await self.prepare(latency=(20, 20), backpressure=0, ring_log2=3)
        env.set_latency(read=(20, 20), write=(0, 0), write_resp=(20, 20))
        spec = sm.TreeSpec(leaf_count=LEAVES, tmpl_len=22 + 2 * N, n=N, left_off=22,
                           right_off=22 + N, hgt_off=14, hgt_bytes=4, idx_off=18, idx_bytes=4,
                           pre_src=sm.SEQ_PRE_MEM, spill_len=0)
        tree = gen.seq_job(qm.OP_TREE, qm.MODE_SHA256, spec, rng.randbytes(N * LEAVES),
                           rng.randbytes(14) + bytes(8 + 2 * N), rng.randbytes(N) + bytes(48))
        since = self.mon.mark()
        start, exps = await self.submit_all({0: [tree]}, max_idle=200_000)
        last = max(cycle for cycle, _, _ in env.driver.records)
        per_node = (last / ACLK_PER_ECLK - start) / (LEAVES - 1)
        rate, total, paired = self.lane_rate(since)
        res = self.model.seq_results[(exps[0].queue, exps[0].sq_index)]
        self.report(f"{self.get_type_name()} ({env.cfg.name}): model status "
                    f"{qm.STATUS_NAMES[res.status]}, {res.nodes} nodes, model pairing rate "
                    f"{res.pairing_rate:.2f} %; {total} SHA-256 lane-blocks, {paired} paired; "
                    f"{env.cpl_sb.summary()}")
        self.require_all_ok()
        self.report(f"PERF top_tree_pairing_rate {rate:.2f} percent limit none")
        self.perf("top_tree_sha256_eclk_per_node", per_node, "eclk_cycles", LIMIT,
                  at_least=False)
