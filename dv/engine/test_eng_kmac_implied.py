"""Engine test: KMAC128/256 and KMACXOF128/256 in the programming model's form, n_len = 0.

The job header carries n_len = 0 and the stream carries S || message only: the framing unit
implies the function name N = "KMAC" (NIST SP 800-185 section 4.3; Programming model,
"Descriptor": KMAC's N is "KMAC" and n_len must be 0). S of 0 to 16 bytes (the message
starts at every byte offset of an 8-byte beat, twice, where the beats before it are full; the
beats' byte counts are random as in every group), S lengths around the point where
bytepad(encode_string("KMAC") || encode_string(S)) grows to a second rate block, and random S
up to 400 bytes; keys of 0 to 64 bytes from the key port; message lengths near one and two
rates and random; KMAC tags of the default size (out_len 0), shorter (1 byte up) and longer
(up to several rate blocks, which re-permute), KMACXOF outputs of 1 byte to several rate
blocks. Expected values: NIST SP 800-185 KMAC with N = "KMAC" from the reference model's
kmac_bytes: pycryptodome where it accepts the key and tag length, else the openssl command
line (keys of 4 bytes or more, xof:1 for KMACXOF), else the model's own SP 800-185
construction (keys under 4 bytes).
"""

import pyuvm

from model import hce_hash_model as hm
from eng_base_test import EngBaseTest


@pyuvm.test()
class EngKmacImpliedTest(EngBaseTest):
    SEED = 131

    def out_lens(self, mode):
        rate = hm.block_bytes(mode)
        dig = hm.digest_bytes(mode)
        rng = self.rng
        if mode in (hm.MODE_KMAC128, hm.MODE_KMAC256):
            return [0, 0, 1, 7, dig - 1, rng.randrange(1, dig), dig + 1, rate, rate + 1,
                    rng.randrange(dig + 1, 4 * rate), 3 * rate + 5]
        return [1, 7, 8, rng.randrange(1, rate), rate - 1, rate, rate + 1, 2 * rate,
                rng.randrange(rate, 4 * rate), 4 * rate + 3, 2 * rate + 1]

    def kmac_job(self, mode, msg_len, s_len, key_len, out_len):
        key = self.rand_bytes(key_len)
        s = self.rand_bytes(s_len)
        msg = self.rand_bytes(msg_len)
        item = self.job(mode, msg=msg, key=key, s=s, n=b"", out_len=out_len,
                        key_slot=self.rng.randrange(16))
        # n_len = 0 on the header and no N on the stream: the expected value is still KMAC
        # with N = "KMAC" (NIST SP 800-185 section 4.3), not cSHAKE with an empty N.
        item.expected = hm.engine_job(hm.OP_MAC, mode, msg, out_len, key, hm.ST_OK,
                                      b"KMAC", s)
        return item

    async def body(self):
        rng = self.rng
        key_lens = [0, 1, 3, 4, 15, 16, 31, 32, 33, 63, 64]
        items = []
        for mode in hm.KMAC_MODES:
            rate = hm.block_bytes(mode)
            # The first block holds left_encode(rate) || left_encode(32) || "KMAC" (8 bytes),
            # left_encode(8 |S|) (2 or 3 bytes) and S: S of rate - 11 .. rate - 9 bytes ends
            # the first block exactly or spills into a second one.
            s_lens = list(range(0, 17)) + [29, 31, 32, 33, rate - 12, rate - 11, rate - 10,
                                            rate - 9, rate - 8, rate + 5,
                                            rng.randrange(17, 401), rng.randrange(17, 401)]
            outs = self.out_lens(mode)
            msg_lens = [0, 1, 7, 8, rate - 1, rate, rate + 1, 2 * rate + 3]
            for i, s_len in enumerate(s_lens):
                if i < len(msg_lens):
                    msg_len = msg_lens[i]
                else:
                    msg_len = rng.randrange(0, 700)
                key_len = key_lens[i % len(key_lens)] if i < 22 else rng.randrange(0, 65)
                out_len = outs[i % len(outs)]
                items.append(self.kmac_job(mode, msg_len, s_len, key_len, out_len))
        await self.run_jobs(items)
