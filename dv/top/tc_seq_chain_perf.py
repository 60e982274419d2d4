"""Sixteen SHA-256 chain jobs of 15 steps with a cached midstate, submitted together:
eclk cycles from the doorbell to the last completion record (Datacenter-RoT).

The chains are SLH-DSA's F with n = 16 (FIPS 205, section 11.2.1): the prefix block
PK.seed || toByte(0, 48) from memory (SEQ_PRE_MEM), a 38-byte template (the 22-byte compressed
address and the chain value at offset 22), the hash address at offset 18 (4 bytes) as the step
counter and the chain address at offset 14 (4 bytes) as the chain index. All sixteen go into
one queue behind one doorbell. The time runs from the doorbell's AXI4-Lite write to the last
beat of the last completion record, converted from aclk (2 ns) to eclk (2.5 ns) cycles. The
figure is printed as `PERF top_chain_16x15_eclk <value> eclk_cycles limit 2500` (the
specification's limit); above it the test fails. The results are checked against the
sequencer's reference model as in every test.
"""

import hce_seq_model as sm
from hce_seq_jobs import chain_job, eclk_to_records, install
from hce_test_base import HceBaseTest

LIMIT = 2500
JOBS = 16
STEPS = 15


class HceSeqChainPerfTest(HceBaseTest):
    """top_chain_16x15_eclk."""

    max_cycles = 20_000

    async def body(self):
        env = self.env
        drv = env.driver
        install(env)
        await self.setup_queues([0])
        descs = []
        for i in range(JOBS):
            spec = sm.ChainSpec(cidx_val=i, start_ctr=0, tmpl_len=38, n=16, cv_off=22,
                                step_count=STEPS, ctr_off=18, cidx_off=14, ctr_bytes=4,
                                cidx_bytes=4, pre_src=sm.SEQ_PRE_MEM)
            descs.append(chain_job(env, sm.MODE_SHA256, spec, out_len=16))
        for d in descs:
            drv.write_descriptor(0, d)
        eclk, aclk, start = await eclk_to_records(env, 0, JOBS, 20_000)
        self.report(f"{self.get_type_name()}: doorbell at aclk cycle {start}: {aclk} aclk "
                    f"cycles, {eclk} eclk cycles to the last completion record")
        self.report(f"PERF top_chain_16x15_eclk {eclk} eclk_cycles limit {LIMIT}")
        if eclk > LIMIT:
            raise AssertionError(f"16 chains of 15 steps took {eclk} eclk cycles, above the "
                                 f"specification's limit of {LIMIT}")
