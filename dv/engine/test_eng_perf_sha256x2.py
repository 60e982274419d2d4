"""Engine performance: eclk cycles per pair of SHA-256 blocks in dual-lane mode, steady state.

Three dual-lane pairs of two 4096-byte SHA-256 jobs (lane 0 and lane 1, paired = 1) run back to
back with no input gaps and no output backpressure. Measured over whole pairs from the DUT's
handshakes: the cycles from the rising edge that accepts the last output beat of pair 1 (the
later of its two lanes) to the edge that accepts the last output beat of pair 3, divided by
the 130 block pairs of pairs 2 and 3 (65 each: 64 message blocks and the padding block per
lane, FIPS 180-4 section 5.1). Pair 1 only fills the pipeline. Limit: the specification's 72
cycles per two 512-bit blocks per core.
"""

import pyuvm

from model import hce_hash_model as hm
from eng_base_test import EngBaseTest

LIMIT = 72
PAIRS = 3
MSG_LEN = 4096


@pyuvm.test()
class EngPerfSha256x2Test(EngBaseTest):
    SEED = 115

    def configure(self, cfg):
        cfg.no_stalls()

    async def body(self):
        groups = [self.pair(hm.MODE_SHA256, MSG_LEN, hm.MODE_SHA256, MSG_LEN)
                  for _ in range(PAIRS)]
        await self.steady_state_perf(groups, hm.sha2_block_count(hm.MODE_SHA256, MSG_LEN),
                                     "sha256x2_cycles_per_block_pair", LIMIT)
