"""Engine performance: eclk cycles per SHA-512 block on a 4 KiB message, no stalls.

Measured from the DUT's handshakes: the cycle whose rising edge accepts the first message beat
to the cycle whose edge accepts the last output beat, divided by the 33 compression blocks of a
4096-byte message (32 message blocks and the padding block, FIPS 180-4 section 5.1). The input
streams one 8-byte beat per cycle and the output is never stalled; the figure includes the
fill and drain latency of one job. Limit: the specification's 88 cycles per 1024-bit block.
"""

import pyuvm

from model import hce_hash_model as hm
from eng_base_test import EngBaseTest

LIMIT = 88


@pyuvm.test()
class EngPerfSha512Test(EngBaseTest):
    SEED = 114

    def configure(self, cfg):
        cfg.no_stalls()

    async def body(self):
        item = self.job(hm.MODE_SHA512, 4096)
        await self.run_jobs([item])
        entry = self.entry_of(item)
        if entry.out_last_cycle is None or item.first_beat_cycle is None:
            self.env.sb.error("SHA-512 performance job produced no output")
            return
        blocks = hm.sha2_block_count(hm.MODE_SHA512, 4096)
        cycles = entry.out_last_cycle - item.first_beat_cycle
        self.report_perf("sha512_cycles_per_block", cycles / blocks, LIMIT)
