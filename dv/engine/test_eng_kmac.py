"""Engine test: KMAC128/256 and KMACXOF128/256 with keys from the key port.

Keys of 0..64 bytes (all the edge sizes and random ones), the function name N = "KMAC" on the
stream (SP 800-185 section 4.3), S random or empty; every message length within 9 bytes of one
and two rates (the message starts on a rate boundary after the two bytepad prefixes, and
right_encode(L) adds 2 or 3 bytes after it) and random lengths; KMAC with out_len 0 (32 or 64
bytes) or a tag of 1..digest bytes, KMACXOF with 1 byte to several rate blocks. Expected
values: pycryptodome where it accepts the key and tag, the openssl command line for other keys
of 4 bytes or more and for KMACXOF, the model's SP 800-185 construction for keys under 4 bytes
(itself checked against pycryptodome's cSHAKE in dv/model).
"""

import pyuvm

from model import hce_hash_model as hm
from eng_base_test import EngBaseTest


@pyuvm.test()
class EngKmacTest(EngBaseTest):
    SEED = 105

    def kmac_job(self, mode, msg_len, key_len):
        rate = hm.block_bytes(mode)
        if mode in (hm.MODE_KMAC128, hm.MODE_KMAC256):
            out_len = self.rng.choice([0, 0, 8, hm.digest_bytes(mode),
                                       self.rng.randrange(1, hm.digest_bytes(mode) + 1)])
        else:
            out_len = self.rng.choice([self.rng.randrange(1, 64), rate, rate + 1,
                                       self.rng.randrange(1, 4 * rate)])
        s = self.rand_bytes(self.rng.choice([0, 0, 1, 13, 100]))
        return self.job(mode, msg_len, key=self.rand_bytes(key_len), s=s, out_len=out_len,
                        key_slot=self.rng.randrange(16))

    async def body(self):
        items = []
        key_lens = [0, 1, 3, 4, 15, 16, 31, 32, 33, 63, 64]
        for mode in hm.KMAC_MODES:
            rate = hm.block_bytes(mode)
            for i, n in enumerate(self.boundary_lengths(rate)):
                items.append(self.kmac_job(mode, n, key_lens[i % len(key_lens)]))
            for _ in range(4):
                items.append(self.kmac_job(mode, self.rng.randrange(0, 1200),
                                           self.rng.randrange(0, 65)))
        await self.run_jobs(items)
