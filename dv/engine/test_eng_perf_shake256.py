"""Engine performance: eclk cycles per SHAKE256 rate block (1088 bits) on 4 KiB, no stalls.

Measured from the DUT's handshakes: the cycle whose rising edge accepts the first message beat
to the cycle whose edge accepts the last output beat (the default 64-byte output, no extra
permutation), divided by the 31 absorbed blocks of a 4096-byte message (30 full 136-byte blocks
and the padded last block, FIPS 202 section 4). The input streams one 8-byte beat per cycle and
the output is never stalled; the figure includes fill and drain latency. Limit: the
specification's 28 cycles per 1088-bit rate block.
"""

import pyuvm

from model import hce_hash_model as hm
from eng_base_test import EngBaseTest

LIMIT = 28


@pyuvm.test()
class EngPerfShake256Test(EngBaseTest):
    SEED = 116

    def configure(self, cfg):
        cfg.no_stalls()

    async def body(self):
        item = self.job(hm.MODE_SHAKE256, 4096)
        await self.run_jobs([item])
        entry = self.entry_of(item)
        if entry.out_last_cycle is None or item.first_beat_cycle is None:
            self.env.sb.error("SHAKE256 performance job produced no output")
            return
        blocks = 4096 // hm.block_bytes(hm.MODE_SHAKE256) + 1
        cycles = entry.out_last_cycle - item.first_beat_cycle
        self.report_perf("shake256_cycles_per_block", cycles / blocks, LIMIT)
