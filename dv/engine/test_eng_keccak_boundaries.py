"""Engine test: every SHA-3 and SHAKE message length within 9 bytes of a rate boundary.

For SHA3-224/256/384/512 and SHAKE128/256 (default output length): lengths 0..9, rate +- 9
and two rates +- 9, with random stalls; the last byte of a block is where the domain bits and
the final padding bit share one byte (FIPS 202 section B.2).
"""

import pyuvm

from model import hce_hash_model as hm
from eng_base_test import EngBaseTest


@pyuvm.test()
class EngKeccakBoundariesTest(EngBaseTest):
    SEED = 103

    async def body(self):
        items = []
        for mode in hm.SHA3_MODES + hm.SHAKE_MODES:
            for n in self.boundary_lengths(hm.block_bytes(mode)):
                items.append(self.job(mode, n))
        await self.run_jobs(items)
