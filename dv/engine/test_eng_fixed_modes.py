"""Engine test: the twelve fixed-output modes, default and truncated digests, with stalls.

SHA-224, SHA-256, SHA-384, SHA-512, SHA-512/224, SHA-512/256, SHA3-224/256/384/512 and
SHAKE128/256 at their default output (out_len = 0: 32 and 64 bytes), each over the empty
message, short messages, one block either side and random lengths; the same with out_len set
to the digest size and to a random truncation (1 .. digest - 1, the first out_len bytes).
"""

import pyuvm

from model import hce_hash_model as hm
from eng_base_test import EngBaseTest


@pyuvm.test()
class EngFixedModesTest(EngBaseTest):
    SEED = 101

    async def body(self):
        items = []
        for mode in hm.FIXED_OUTPUT_MODES:
            b = hm.block_bytes(mode)
            d = hm.digest_bytes(mode)
            for n in (0, 1, 3, 17, b - 1, b, b + 1, 3 * b + 5, self.rng.randrange(1, 1200)):
                items.append(self.job(mode, n))
            items.append(self.job(mode, self.rng.randrange(0, 300), out_len=d))
            for _ in range(3):
                items.append(self.job(mode, self.rng.randrange(0, 300),
                                      out_len=self.rng.randrange(1, d)))
            items.append(self.job(mode, self.rng.randrange(0, 300), out_len=1))
        await self.run_jobs(items)
