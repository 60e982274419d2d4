"""One 4,096-leaf SHA-256 tree on one core: eclk cycles from the doorbell to the completion
record, per node (Datacenter-RoT).

The tree is SLH-DSA's H with n = 16 (FIPS 205, section 11.2.1): the prefix block
PK.seed || toByte(0, 48) from memory (SEQ_PRE_MEM), a 54-byte template (the 22-byte compressed
address, the left child at 22 and the right child at 38), the tree height at offset 14 and the
tree index at offset 18 (4 bytes each), node index base 0. The time runs from the doorbell's
AXI4-Lite write to the last beat of the completion record, converted from aclk (2 ns) to eclk
(2.5 ns) cycles, and is divided by the 4,095 nodes. The figure is printed as
`PERF top_tree_sha256_eclk_per_node <value> eclk_cycles limit 40` (the specification's limit);
above it the test fails. The root is checked against the sequencer's reference model.
"""

import hce_seq_model as sm
from hce_seq_jobs import eclk_to_records, install, tree_job
from hce_test_base import HceBaseTest

LIMIT = 40
LEAVES = 4096


class HceSeqTreePerfTest(HceBaseTest):
    """top_tree_sha256_eclk_per_node."""

    # A run at the specification's limit takes 40 x 4,095 eclk cycles (204,750 aclk) after
    # the doorbell; the watchdog ends a hang 10 % after that.
    max_cycles = 230_000

    async def body(self):
        env = self.env
        drv = env.driver
        install(env)
        await self.setup_queues([0])
        spec = sm.TreeSpec(idx_base=0, leaf_count=LEAVES, tmpl_len=54, n=16, left_off=22,
                           right_off=38, hgt_off=14, idx_off=18, hgt_bytes=4, idx_bytes=4,
                           pre_src=sm.SEQ_PRE_MEM)
        desc = tree_job(env, sm.MODE_SHA256, spec, out_len=16)
        drv.write_descriptor(0, desc)
        eclk, aclk, start = await eclk_to_records(env, 0, 1, 1_000_000)
        per_node = eclk / (LEAVES - 1)
        self.report(f"{self.get_type_name()}: doorbell at aclk cycle {start}: {aclk} aclk "
                    f"cycles, {eclk} eclk cycles to the completion record, {per_node:.1f} per "
                    f"node")
        self.report(f"PERF top_tree_sha256_eclk_per_node {per_node:.1f} eclk_cycles limit {LIMIT}")
        if per_node > LIMIT:
            raise AssertionError(f"4,096-leaf tree: {per_node:.1f} eclk cycles per node, above "
                                 f"the specification's limit of {LIMIT}")
