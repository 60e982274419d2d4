"""Engine performance: eclk cycles per SHAKE256 rate block (1088 bits) on 4 KiB, steady state.

Four 4096-byte SHAKE256 jobs with the default 64-byte output (no extra permutation) run back
to back with no input gaps and no output backpressure. Measured over whole jobs from the DUT's
handshakes: the cycles from the rising edge that accepts the last output beat of job 1 to the
edge that accepts the last output beat of job 4, divided by the 93 absorbed blocks of jobs 2
to 4 (31 each: 30 full 136-byte blocks and the padded last block, FIPS 202 section 4). Job 1
only fills the pipeline. Limit: the specification's 28 cycles per 1088-bit rate block per core.
"""

import pyuvm

from model import hce_hash_model as hm
from eng_base_test import EngBaseTest

LIMIT = 28
JOBS = 4
MSG_LEN = 4096


@pyuvm.test()
class EngPerfShake256Test(EngBaseTest):
    SEED = 116

    def configure(self, cfg):
        cfg.no_stalls()

    async def body(self):
        rate = hm.block_bytes(hm.MODE_SHAKE256)
        groups = [[self.job(hm.MODE_SHAKE256, MSG_LEN)] for _ in range(JOBS)]
        await self.steady_state_perf(groups, MSG_LEN // rate + 1,
                                     "shake256_cycles_per_block", LIMIT)
