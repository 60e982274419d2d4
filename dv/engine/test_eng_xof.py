"""Engine test: SHAKE128/256 and cSHAKE128/256 with random output lengths and strings.

Output lengths from 1 byte to several rate blocks (re-permutation in the squeeze unit), and
around one and two rate blocks; cSHAKE with N and S random, empty, or one of them empty (with
both empty it is SHAKE, SP 800-185 section 3.3); N + S long enough that bytepad spans two
blocks; every cSHAKE message length within 9 bytes of one and two rates after the bytepad
prefix.
"""

import pyuvm

from model import hce_hash_model as hm
from eng_base_test import EngBaseTest


@pyuvm.test()
class EngXofTest(EngBaseTest):
    SEED = 104

    def out_len(self, rate):
        pick = self.rng.random()
        if pick < 0.3:
            return self.rng.randrange(1, 65)
        if pick < 0.6:
            return self.rng.choice([rate - 1, rate, rate + 1, 2 * rate - 1, 2 * rate,
                                    2 * rate + 1])
        return self.rng.randrange(1, 5 * rate)

    def strings(self):
        kind = self.rng.randrange(5)
        n = b"" if kind in (0, 1) else self.rand_bytes(self.rng.randrange(1, 40))
        s = b"" if kind in (0, 2) else self.rand_bytes(self.rng.randrange(1, 90))
        if kind == 4:
            s = self.rand_bytes(self.rng.randrange(160, 240))  # bytepad over two blocks
        return n, s

    async def body(self):
        items = []
        for mode in hm.SHAKE_MODES:
            rate = hm.block_bytes(mode)
            for _ in range(16):
                items.append(self.job(mode, self.rng.randrange(0, 3 * rate),
                                      out_len=self.out_len(rate)))
        for mode in hm.CSHAKE_MODES:
            rate = hm.block_bytes(mode)
            for n_len in self.boundary_lengths(rate):
                n, s = self.strings()
                items.append(self.job(mode, n_len, n=n, s=s, out_len=self.out_len(rate)))
            for _ in range(8):
                n, s = self.strings()
                items.append(self.job(mode, self.rng.randrange(0, 1500), n=n, s=s,
                                      out_len=self.out_len(rate)))
        await self.run_jobs(items)
