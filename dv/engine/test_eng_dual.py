"""Engine test: dual-lane SHA-224/256 pairs (paired = 1, lane 0 then lane 1).

Pairs of different lengths, among them a lane whose length field spills into an extra block
while the other lane's does not (55 and 56 bytes; 119 and 120 bytes), empty messages on one or
both lanes, SHA-224 with SHA-256, random pairs up to 2 KiB, and single SHA-256 jobs
(paired = 0, lane 0 only) between the pairs; with input gaps and output backpressure.
"""

import pyuvm

from model import hce_hash_model as hm
from eng_base_test import EngBaseTest

SHA224 = hm.MODE_SHA224
SHA256 = hm.MODE_SHA256


@pyuvm.test()
class EngDualTest(EngBaseTest):
    SEED = 108

    async def body(self):
        directed = [
            (SHA256, 55, SHA256, 56), (SHA256, 56, SHA256, 55), (SHA224, 119, SHA256, 120),
            (SHA256, 120, SHA224, 119), (SHA256, 0, SHA256, 0), (SHA256, 0, SHA256, 64),
            (SHA224, 64, SHA224, 0), (SHA256, 63, SHA256, 64), (SHA256, 1, SHA256, 700),
            (SHA224, 300, SHA256, 3),
        ]
        items = []
        for m0, l0, m1, l1 in directed:
            items += self.pair(m0, l0, m1, l1)
        items.append(self.job(SHA256, 100))
        await self.run_jobs(items)
        items = []
        for i in range(14):
            m0 = self.rng.choice([SHA224, SHA256])
            m1 = self.rng.choice([SHA224, SHA256])
            items += self.pair(m0, self.rng.randrange(0, 2048), m1, self.rng.randrange(0, 2048),
                               out_len=0)
            if i % 4 == 3:
                items.append(self.job(self.rng.choice([SHA224, SHA256]),
                                      self.rng.randrange(0, 500)))
        await self.run_jobs(items)
