"""Engine test: abort_i in the middle of a block, then normal work.

With one job or one dual-lane pair accepted and part of a block absorbed, abort_i is pulsed:
every accepted job lane must end with ST_ABORTED and no output, the rest of its stream up to
`last` is still consumed, and idle_o must rise. After each abort a few normal jobs must give
correct results (the state bank and buffers start clean). Cases: SHA-512, SHA3-256, HMAC-SHA256,
KMAC128, SHAKE256 with a long output, and a SHA-256 pair.
"""

import pyuvm

from model import hce_hash_model as hm
from eng_base_test import EngBaseTest


@pyuvm.test()
class EngAbortTest(EngBaseTest):
    SEED = 111

    async def abort_case(self, items, beats):
        env = self.env
        sent = [d.beats_sent for d in env.dat_drv]
        accepted = env.job_drv.accepted
        lanes = {it.lane for it in items}
        await self.send(items)
        ok = await env.wait_until(
            lambda: env.job_drv.accepted == accepted + len(items)
            and all(env.dat_drv[ln].beats_sent >= sent[ln] + beats for ln in lanes),
            20000, f"{beats} message beats of {len(items)} job lanes")
        if ok:
            await env.abort()
        await env.drain()
        follow = [self.job(hm.MODE_SHA256, 100), self.job(hm.MODE_SHA3_512, 200),
                  self.job(hm.MODE_SHA512, 130)]
        follow += self.pair(hm.MODE_SHA256, 70, hm.MODE_SHA224, 10)
        await self.run_jobs(follow)

    async def body(self):
        await self.abort_case([self.job(hm.MODE_SHA512, 2048)], 21)
        await self.abort_case([self.job(hm.MODE_SHA3_256, 1024)], 22)
        await self.abort_case([self.job(hm.MODE_SHA256, 1024, opcode=hm.OP_MAC,
                                        key=self.rand_bytes(20), key_slot=3)], 13)
        await self.abort_case([self.job(hm.MODE_KMAC128, 1024, key=self.rand_bytes(32),
                                        key_slot=1)], 30)
        await self.abort_case([self.job(hm.MODE_SHAKE256, 1500, out_len=3000)], 40)
        await self.abort_case(self.pair(hm.MODE_SHA256, 1024, hm.MODE_SHA256, 1500), 12)
