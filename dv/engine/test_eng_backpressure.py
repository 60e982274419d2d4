"""Engine test: long output backpressure bursts and long input gaps, mixed jobs.

out_ready_i is held low for bursts of up to 300 cycles and each message lane pauses for bursts
of up to 300 cycles, on top of single-cycle stalls, so that the squeeze unit, the core and the
framing unit all fill up and hold their state: fixed-output hashes, XOFs with outputs of
several rate blocks (a held capture across re-permutations), HMAC and KMAC with slow keys, and
dual-lane pairs of different lengths (one lane's output held while the other lane absorbs).
"""

import pyuvm

from model import hce_hash_model as hm
from eng_base_test import EngBaseTest


@pyuvm.test()
class EngBackpressureTest(EngBaseTest):
    SEED = 119

    def configure(self, cfg):
        cfg.out_stall_prob = 0.3
        cfg.out_burst_prob = 0.01
        cfg.dat_gap_prob = 0.2
        cfg.dat_burst_prob = 0.004
        cfg.sts_stall_prob = 0.5
        cfg.key_latency_max = 50

    async def body(self):
        rng = self.rng
        items = []
        for _ in range(3):
            for mode in (hm.MODE_SHA256, hm.MODE_SHA512_224, hm.MODE_SHA3_384):
                items.append(self.job(mode, rng.randrange(0, 1500)))
            for mode in (hm.MODE_SHAKE128, hm.MODE_CSHAKE256):
                kw = {"n": self.rand_bytes(5), "s": self.rand_bytes(9)} \
                    if mode == hm.MODE_CSHAKE256 else {}
                items.append(self.job(mode, rng.randrange(0, 800),
                                      out_len=rng.randrange(300, 4 * hm.block_bytes(mode)),
                                      **kw))
            items.append(self.job(hm.MODE_SHA384, rng.randrange(0, 900), opcode=hm.OP_MAC,
                                  key=self.rand_bytes(rng.randrange(0, 65)),
                                  key_slot=rng.randrange(16)))
            items.append(self.job(hm.MODE_KMACXOF128, rng.randrange(0, 900),
                                  key=self.rand_bytes(rng.randrange(0, 65)),
                                  key_slot=rng.randrange(16), out_len=rng.randrange(1, 500)))
            items += self.pair(hm.MODE_SHA256, rng.randrange(0, 200), hm.MODE_SHA224,
                               rng.randrange(600, 1500))
            items += self.pair(hm.MODE_SHA224, rng.randrange(600, 1500), hm.MODE_SHA256,
                               rng.randrange(0, 200))
        await self.run_jobs(items)
