"""Engine test: HMAC with all six SHA-2 functions and keys from the key port (FIPS 198-1).

Keys of 0..64 bytes (shorter than, and for SHA-224/256 equal to, the block size); every message
length within 9 bytes of one and two blocks and around the point where the inner hash's length
field spills into an extra block (the inner hash absorbs one key block before the message), and
random lengths; tags of the full digest size and truncated. Expected values from the
cryptography package.
"""

import pyuvm

from model import hce_hash_model as hm
from eng_base_test import EngBaseTest


@pyuvm.test()
class EngHmacTest(EngBaseTest):
    SEED = 106

    async def body(self):
        items = []
        key_lens = [0, 1, 20, 32, 48, 63, 64]
        for mode in hm.SHA2_MODES:
            b = hm.block_bytes(mode)
            spill = b - hm.sha2_length_field_bytes(mode)
            extra = list(range(spill - 3, spill + 3)) + list(range(b + spill - 3, b + spill + 3))
            for i, n in enumerate(self.boundary_lengths(b, extra)):
                items.append(self.job(mode, n, opcode=hm.OP_MAC,
                                      key=self.rand_bytes(key_lens[i % len(key_lens)]),
                                      key_slot=i % 16))
            for _ in range(4):
                d = hm.digest_bytes(mode)
                items.append(self.job(mode, self.rng.randrange(0, 1000), opcode=hm.OP_MAC,
                                      key=self.rand_bytes(self.rng.randrange(0, 65)),
                                      out_len=self.rng.choice([0, d, self.rng.randrange(1, d)]),
                                      key_slot=self.rng.randrange(16)))
        await self.run_jobs(items)
