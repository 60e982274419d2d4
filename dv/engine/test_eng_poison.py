"""Engine test: a poisoned input beat ends its job lane with ST_RD_SLVERR and no output.

Poison on the first, a middle (inside a block) and the last beat, for SHA-256, SHA-512,
SHA3-256, SHAKE128 with a long output, cSHAKE, HMAC and KMAC; one lane of a dual-lane pair
poisoned while the other lane completes (each lane in turn); normal jobs between and after
them, which must be unaffected.
"""

import pyuvm

from model import hce_hash_model as hm
from eng_base_test import EngBaseTest


@pyuvm.test()
class EngPoisonTest(EngBaseTest):
    SEED = 109

    @staticmethod
    def poison(item, beat):
        item.poison_beat = beat
        item.expected = hm.JobResult(b"", hm.ST_RD_SLVERR)
        return item

    async def body(self):
        cfg = self.env.cfg
        cfg.full_beats = True  # beat indices below count whole 8-byte beats
        cases = [
            (hm.MODE_SHA256, 300, {}), (hm.MODE_SHA512, 1000, {}),
            (hm.MODE_SHA3_256, 500, {}), (hm.MODE_SHAKE128, 400, {"out_len": 1000}),
            (hm.MODE_CSHAKE256, 400, {"n": b"name", "s": b"custom"}),
            (hm.MODE_SHA384, 600, {"opcode": hm.OP_MAC, "key": b"k" * 40}),
            (hm.MODE_KMAC128, 500, {"key": b"q" * 32, "s": b"tag"}),
        ]
        items = []
        for mode, n, kw in cases:
            for where in ("first", "middle", "last"):
                item = self.job(mode, n, **kw)
                beats = (len(item.stream()) + 7) // 8
                beat = {"first": 0, "middle": beats // 2 + 3, "last": beats - 1}[where]
                items.append(self.poison(item, beat))
                items.append(self.job(mode, self.rng.randrange(0, 400), **kw))
        await self.run_jobs(items)
        # One lane of a pair poisoned in the middle of a block, the other completes.
        cfg.full_beats = False
        items = []
        for bad_lane in (0, 1, 0, 1):
            lens = [self.rng.randrange(200, 1200), self.rng.randrange(200, 1200)]
            pair = self.pair(hm.MODE_SHA256, lens[0], hm.MODE_SHA256, lens[1])
            self.poison(pair[bad_lane], self.rng.randrange(2, lens[bad_lane] // 8))
            items += pair
            items.append(self.job(hm.MODE_SHA256, 150))
        await self.run_jobs(items)
