"""Engine test: random jobs of every mode and opcode, lengths up to 8 KiB, varying stalls.

Three batches of mixed jobs (plain hashes, XOFs, cSHAKE, HMAC, KMAC, dual-lane pairs) with
random message lengths (most under 1 KiB, some up to 8 KiB), output lengths and keys: first
with no stalls, then with heavy input gaps and output backpressure, then moderate.
"""

import pyuvm

from model import hce_hash_model as hm
from eng_base_test import EngBaseTest


@pyuvm.test()
class EngRandomTest(EngBaseTest):
    SEED = 107

    def random_job(self, max_len):
        rng = self.rng
        mode = rng.choice(hm.VALID_MODES)
        n_len = rng.randrange(0, max_len + 1)
        kw = {}
        opcode = hm.OP_HASH
        if mode in hm.KMAC_MODES or (mode in hm.SHA2_MODES and rng.random() < 0.3):
            opcode = hm.OP_MAC
            kw["key"] = self.rand_bytes(rng.randrange(0, 65))
            kw["key_slot"] = rng.randrange(16)
        if mode in hm.CSHAKE_MODES:
            kw["n"] = self.rand_bytes(rng.choice([0, 3, 20]))
        if mode in hm.CUST_MODES:
            kw["s"] = self.rand_bytes(rng.choice([0, 5, 50]))
        d = hm.digest_bytes(mode)
        if hm.is_xof(mode):
            kw["out_len"] = rng.choice([0, rng.randrange(1, 600)])
        else:
            kw["out_len"] = rng.choice([0, 0, d, rng.randrange(1, d + 1)])
        return self.job(mode, n_len, opcode=opcode, **kw)

    def batch(self, count):
        items = []
        for _ in range(count):
            if self.rng.random() < 0.15:
                m0 = self.rng.choice([hm.MODE_SHA224, hm.MODE_SHA256])
                m1 = self.rng.choice([hm.MODE_SHA224, hm.MODE_SHA256])
                items += self.pair(m0, self.rng.randrange(0, 1500), m1,
                                   self.rng.randrange(0, 1500))
            else:
                items.append(self.random_job(8192 if self.rng.random() < 0.25 else 1024))
        return items

    async def body(self):
        cfg = self.env.cfg
        cfg.no_stalls()
        await self.run_jobs(self.batch(12))
        cfg.full_beats = False
        cfg.dat_gap_prob, cfg.out_stall_prob, cfg.sts_stall_prob = 0.5, 0.6, 0.5
        cfg.job_gap_prob, cfg.key_req_stall_prob = 0.3, 0.5
        cfg.key_latency_min, cfg.key_latency_max = 1, 30
        await self.run_jobs(self.batch(12))
        cfg.dat_gap_prob, cfg.out_stall_prob, cfg.sts_stall_prob = 0.2, 0.2, 0.2
        await self.run_jobs(self.batch(14))
