"""Engine performance: eclk cycles per pair of SHA-256 blocks in dual-lane mode, no stalls.

Two 4 KiB SHA-256 jobs run paired (lane 0 and lane 1). Measured from the DUT's handshakes: the
cycle whose rising edge accepts the first message beat of either lane to the cycle whose edge
accepts the last output beat of either lane, divided by the 65 block pairs (64 message blocks
and the padding block per lane, FIPS 180-4 section 5.1). Both lanes stream one beat per cycle
and the output is never stalled; the figure includes fill and drain latency. Limit: the
specification's 72 cycles per pair of 512-bit blocks.
"""

import pyuvm

from model import hce_hash_model as hm
from eng_base_test import EngBaseTest

LIMIT = 72


@pyuvm.test()
class EngPerfSha256x2Test(EngBaseTest):
    SEED = 115

    def configure(self, cfg):
        cfg.no_stalls()

    async def body(self):
        items = self.pair(hm.MODE_SHA256, 4096, hm.MODE_SHA256, 4096)
        await self.run_jobs(items)
        entries = [self.entry_of(it) for it in items]
        if any(e.out_last_cycle is None for e in entries):
            self.env.sb.error("dual-lane SHA-256 performance jobs produced no output")
            return
        blocks = hm.sha2_block_count(hm.MODE_SHA256, 4096)
        cycles = max(e.out_last_cycle for e in entries) - min(it.first_beat_cycle
                                                              for it in items)
        self.report_perf("sha256x2_cycles_per_block_pair", cycles / blocks, LIMIT)
