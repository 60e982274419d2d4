"""Engine test: dual-lane pairs and lone paired headers back to back, with random idle gaps.

Per the engine job interface (architecture specification, "Engine job interface and dual-lane
pairing"): each lane of a pair runs its own job, a lane whose job has finished or that has no
job does not hold back the other, and one lane's length field may spill into an extra block
while the other lane has finished. Cases, each header offered 0 to 20 idle cycles after the
previous one was accepted and each stream pausing 1 to 20 cycles before a beat at random:

* pairs of different lengths where one lane's length field spills into an extra block: one lane
  at 55, 56, 63, 64, 119 or 120 bytes plus a random multiple of 64 (FIPS 180-4 section 5.1: 55
  bytes leave room for the padding byte and the 8-byte length, 56 do not), against a shorter and
  a longer partner, in both lane orders, SHA-224 and SHA-256 drawn per lane;
* SHA-224 paired with SHA-256 on the same message (a lane run with the other lane's initial
  value or truncation gives a wrong digest);
* lone paired headers (paired = 1 with no partner) in lane 0 and in lane 1, mixed at random with
  pairs and whole-core jobs (SHA-256, SHA-512, SHA3-256), which start only when both lanes are
  free.
Expected digests: hashlib, through the reference model.
"""

import pyuvm

from model import hce_hash_model as hm
from eng_base_test import EngBaseTest

SPILL_LENGTHS = (55, 56, 63, 64, 119, 120)
SHA224_256 = (hm.MODE_SHA224, hm.MODE_SHA256)
WHOLE_CORE_MODES = (hm.MODE_SHA256, hm.MODE_SHA512, hm.MODE_SHA3_256)
LONE_GROUPS = 60


@pyuvm.test()
class EngB2bPairsTest(EngBaseTest):
    SEED = 152

    def configure(self, cfg):
        self.idle_gaps(cfg)

    def lane_job(self, lane, length, mode=None, msg=None):
        mode = self.rng.choice(SHA224_256) if mode is None else mode
        return self.job(mode, length, msg=msg, lane=lane, paired=1)

    def spill_pairs(self):
        rng = self.rng
        items = []
        for base in SPILL_LENGTHS:
            for blocks in (0, rng.randrange(1, 7)):
                length = base + 64 * blocks
                for partner in (rng.randrange(0, length), length + rng.randrange(1, 300)):
                    for spill_lane in (0, 1):
                        lens = [partner, partner]
                        lens[spill_lane] = length
                        items += [self.lane_job(0, lens[0]), self.lane_job(1, lens[1])]
        return items

    def mixed_mode_pairs(self):
        items = []
        for length in (0, 55, 56, 64, 200, 1000):
            msg = self.rand_bytes(length)
            modes = list(SHA224_256)
            self.rng.shuffle(modes)
            items += [self.lane_job(0, None, modes[0], msg), self.lane_job(1, None, modes[1], msg)]
        return items

    def lone_mix(self):
        return self.lane_mix(LONE_GROUPS, self.lane_job,
                             lambda length: self.job(self.rng.choice(WHOLE_CORE_MODES), length))

    async def body(self):
        await self.send_spaced(self.spill_pairs())
        await self.send_spaced(self.mixed_mode_pairs())
        await self.env.drain()
        self.env.cfg.out_stall_prob = 0.3
        await self.send_spaced(self.lone_mix())
