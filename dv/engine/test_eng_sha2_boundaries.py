"""Engine test: every SHA-2 message length within 9 bytes of a block boundary.

For the six SHA-2 modes: lengths 0..9, block +- 9 and two blocks +- 9, plus the lengths
around the point where the length field no longer fits the last block (55/56 bytes for
SHA-224/256, 111/112 for the SHA-512 family, FIPS 180-4 section 5.1), with random stalls.
"""

import pyuvm

from model import hce_hash_model as hm
from eng_base_test import EngBaseTest


@pyuvm.test()
class EngSha2BoundariesTest(EngBaseTest):
    SEED = 102

    async def body(self):
        items = []
        for mode in hm.SHA2_MODES:
            b = hm.block_bytes(mode)
            spill = b - hm.sha2_length_field_bytes(mode)  # first length with an extra block
            extra = list(range(spill - 3, spill + 3)) + list(range(b + spill - 3, b + spill + 3))
            for n in self.boundary_lengths(b, extra):
                items.append(self.job(mode, n))
        await self.run_jobs(items)
