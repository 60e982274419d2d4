"""Engine test: a freed lane takes new jobs while the other lane's job runs (lane reuse).

Per the engine job interface (architecture specification, "Engine job interface and dual-lane
pairing") and the framing unit's per-lane jobs (framing unit specification, "Per-lane jobs and
dual-lane mode"): each lane of a dual-lane core runs its own SHA-224/256 job; a lane takes its
next header as soon as its job has ended, while the other lane's job goes on, and each lane's
block words reach the core whatever the other lane's half holds. Cases:

* reuse: a long lane job (1,000 to 3,000 bytes) in one lane, then three to six short lane
  jobs (0 to 200 bytes) in the other lane, SHA-224 and SHA-256 drawn per job, headers in the
  order long job first; every short job must end (its status) before the long one: the short
  jobs ran beside it, not after it;
* mix: random sequences of lone lane jobs in either lane, pairs, and whole-core jobs of other
  modes (SHA-512, SHA-384, SHA3-256, SHAKE128 with an output length, HMAC-SHA-256), with
  random idle gaps, output and status stalls.

Expected values: the reference model (dv/model); every SHA-224/256 digest is also checked
against hashlib here before the job is sent, so that the lanes' results do not rest on the
model alone. Every case prints the test's seed (EngBaseTest.SEED, offset per suite seed).
"""

import hashlib

import pyuvm

from model import hce_hash_model as hm
from eng_base_test import EngBaseTest

SHA224_256 = (hm.MODE_SHA224, hm.MODE_SHA256)
HASHLIB_NAME = {hm.MODE_SHA224: "sha224", hm.MODE_SHA256: "sha256"}
REUSE_ROUNDS = 8
MIX_GROUPS = 70


@pyuvm.test()
class EngLaneReuseTest(EngBaseTest):
    SEED = 161

    def configure(self, cfg):
        self.idle_gaps(cfg)

    def lane_job(self, lane, length):
        mode = self.rng.choice(SHA224_256)
        item = self.job(mode, length, lane=lane, paired=1)
        ref = hashlib.new(HASHLIB_NAME[mode], item.msg).digest()
        assert item.expected.data == ref, f"reference model differs from hashlib: {item}"
        return item

    def other_job(self, length):
        rng = self.rng
        kind = rng.randrange(5)
        if kind == 0:
            return self.job(hm.MODE_SHA512, length)
        if kind == 1:
            return self.job(hm.MODE_SHA384, length)
        if kind == 2:
            return self.job(hm.MODE_SHA3_256, length)
        if kind == 3:
            return self.job(hm.MODE_SHAKE128, length, out_len=rng.randrange(1, 400))
        return self.job(hm.MODE_SHA256, length, opcode=hm.OP_MAC,
                        key=self.rand_bytes(rng.randrange(0, 65)), key_slot=rng.randrange(16))

    async def reuse_round(self, long_lane):
        rng = self.rng
        long_item = self.lane_job(long_lane, rng.randrange(1000, 3001))
        shorts = [self.lane_job(1 - long_lane, rng.randrange(0, 201))
                  for _ in range(rng.randrange(3, 7))]
        await self.send_spaced([long_item] + shorts, gap_max=8)
        await self.env.drain()
        long_entry = self.entry_of(long_item)
        for item in shorts:
            entry = self.entry_of(item)
            if entry is None or entry.sts is None or long_entry is None or \
                    long_entry.sts is None:
                self.env.sb.error(f"lane reuse: {item.convert2string()} or the long job "
                                  f"{long_item.convert2string()} has no status")
                continue
            if entry.sts["cycle"] > long_entry.sts["cycle"]:
                self.env.sb.error(
                    f"lane reuse: {item.convert2string()} ended at cycle "
                    f"{entry.sts['cycle']}, after the long job in the other lane "
                    f"({long_item.convert2string()}, cycle {long_entry.sts['cycle']}): the "
                    f"freed lane did not take it beside the long job")

    def mix(self):
        return self.lane_mix(MIX_GROUPS, self.lane_job, self.other_job, lone_share=0.55)

    async def body(self):
        for k in range(REUSE_ROUNDS):
            await self.reuse_round(k % 2)
        self.env.cfg.out_stall_prob = 0.3
        self.env.cfg.sts_stall_prob = 0.2
        await self.send_spaced(self.mix())
        await self.env.drain()
        self.env.cfg.out_stall_prob = 0.0
        self.env.cfg.sts_stall_prob = 0.0
        # Back to back, no gaps: a lane's next header waits in its header register.
        await self.run_jobs(self.mix())
