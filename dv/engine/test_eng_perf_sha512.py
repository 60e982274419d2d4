"""Engine performance: eclk cycles per SHA-512 block on 4 KiB messages, in steady state.

Four 4096-byte SHA-512 jobs run back to back with no input gaps and no output backpressure.
Measured over whole jobs from the DUT's handshakes: the cycles from the rising edge that
accepts the last output beat of job 1 to the edge that accepts the last output beat of job 4,
divided by the 99 compression blocks of jobs 2 to 4 (33 each: 32 message blocks and the
padding block, FIPS 180-4 section 5.1). Job 1 only fills the pipeline; per-job costs (the
padding block, the squeeze, the status) stay in the figure. Limit: the specification's 88
cycles per 1024-bit block per core.
"""

import pyuvm

from model import hce_hash_model as hm
from eng_base_test import EngBaseTest

LIMIT = 88
JOBS = 4
MSG_LEN = 4096


@pyuvm.test()
class EngPerfSha512Test(EngBaseTest):
    SEED = 114

    def configure(self, cfg):
        cfg.no_stalls()

    async def body(self):
        groups = [[self.job(hm.MODE_SHA512, MSG_LEN)] for _ in range(JOBS)]
        await self.steady_state_perf(groups, hm.sha2_block_count(hm.MODE_SHA512, MSG_LEN),
                                     "sha512_cycles_per_block", LIMIT)
