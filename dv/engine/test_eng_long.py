"""Engine test: long messages of 4 to 8 KiB in every mode, with input gaps and backpressure.

One job of each of the eighteen modes (HMAC for the six SHA-2 modes as well as plain hashes,
KMAC and KMACXOF with keys from the key port, cSHAKE with N and S) with a random message length
from 4096 to 8192 bytes, among them exactly 8192 bytes for SHA-256, SHA-512, SHA3-256 and
SHAKE256, and one dual-lane SHA-256 pair of 8 KiB and 5 KiB; XOF outputs up to four rate
blocks. Runs with random input gaps, output and status backpressure and slow key responses.
"""

import pyuvm

from model import hce_hash_model as hm
from eng_base_test import EngBaseTest

MIN_LEN = 4096
MAX_LEN = 8192
FULL_LEN_MODES = (hm.MODE_SHA256, hm.MODE_SHA512, hm.MODE_SHA3_256, hm.MODE_SHAKE256)


@pyuvm.test()
class EngLongTest(EngBaseTest):
    SEED = 117

    def configure(self, cfg):
        cfg.dat_gap_prob = 0.3
        cfg.out_stall_prob = 0.4
        cfg.sts_stall_prob = 0.3
        cfg.key_latency_max = 40

    def length(self, mode):
        if mode in FULL_LEN_MODES:
            return MAX_LEN
        return self.rng.randrange(MIN_LEN, MAX_LEN + 1)

    async def body(self):
        rng = self.rng
        items = []
        for mode in hm.VALID_MODES:
            kw = {}
            if mode in hm.CSHAKE_MODES:
                kw["n"] = self.rand_bytes(rng.randrange(1, 30))
            if mode in hm.CUST_MODES:
                kw["s"] = self.rand_bytes(rng.randrange(0, 60))
            if mode in hm.KMAC_MODES:
                kw["key"] = self.rand_bytes(rng.randrange(0, 65))
                kw["key_slot"] = rng.randrange(16)
            if hm.is_xof(mode):
                kw["out_len"] = rng.randrange(1, 4 * hm.block_bytes(mode) + 1)
            items.append(self.job(mode, self.length(mode), **kw))
            if hm.is_sha2(mode):
                items.append(self.job(mode, self.length(mode), opcode=hm.OP_MAC,
                                      key=self.rand_bytes(rng.randrange(0, 65)),
                                      key_slot=rng.randrange(16)))
        items += self.pair(hm.MODE_SHA256, MAX_LEN, hm.MODE_SHA224, 5 * 1024)
        await self.run_jobs(items)
