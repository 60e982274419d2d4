"""Engine test: key-store errors and key zeroization in the middle of a MAC job.

A key response with ST_KEY_POLICY, ST_KEY_EMPTY or ST_ECC_KEY ends the job lane with that
status and no output (HMAC-SHA256, HMAC-SHA512, KMAC128, KMACXOF256), the stream still being
consumed; key_zeroize_i pulsed while a MAC job that holds its key is still absorbing ends it
with ST_KEY_ZEROIZED and no output. Normal jobs run between and after.
"""

import pyuvm

from model import hce_hash_model as hm
from eng_base_test import EngBaseTest


@pyuvm.test()
class EngKeyErrorsTest(EngBaseTest):
    SEED = 110

    async def body(self):
        items = []
        for mode in (hm.MODE_SHA256, hm.MODE_SHA512, hm.MODE_KMAC128, hm.MODE_KMACXOF256):
            for st in (hm.ST_KEY_POLICY, hm.ST_KEY_EMPTY, hm.ST_ECC_KEY):
                items.append(self.job(mode, self.rng.randrange(0, 500), opcode=hm.OP_MAC,
                                      key=self.rand_bytes(32), key_status=st,
                                      key_slot=self.rng.randrange(16)))
                items.append(self.job(mode, self.rng.randrange(0, 300), opcode=hm.OP_MAC,
                                      key=self.rand_bytes(self.rng.randrange(0, 65)),
                                      key_slot=self.rng.randrange(16)))
        await self.run_jobs(items)

        env = self.env
        for mode, n in ((hm.MODE_SHA256, 2048), (hm.MODE_KMAC256, 2048),
                        (hm.MODE_SHA512, 3000), (hm.MODE_KMACXOF128, 2500)):
            item = self.job(mode, n, opcode=hm.OP_MAC, key=self.rand_bytes(40),
                            key_slot=5, out_len=0 if mode != hm.MODE_KMACXOF128 else 300)
            requests = env.key_rsp.requests
            sent = env.dat_drv[0].beats_sent
            await self.send([item])
            ok = await env.wait_until(
                lambda: (env.key_rsp.requests > requests and not env.key_rsp.responses
                         and env.dat_drv[0].beats_sent >= sent + 37), 20000,
                "the key response and 37 message beats")
            if ok:
                await env.zeroize(env.sb.pending(), hm.ST_KEY_ZEROIZED)
            await env.drain()
            await self.run_jobs([self.job(mode, 200, opcode=hm.OP_MAC, key=self.rand_bytes(16),
                                          key_slot=5), self.job(hm.MODE_SHA3_256, 100)])
