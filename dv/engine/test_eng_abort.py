"""Engine test: abort_i in the middle of a block, then normal work.

With one job or one dual-lane pair accepted and part of a block absorbed, abort_i is pulsed:
every accepted job lane must end with ST_ABORTED and no output, the rest of its stream up to
`last` is still consumed, and idle_o must rise. After each abort a few normal jobs, among them
MAC jobs with keys from the key port, must give correct results (the state bank, buffers and
key path start clean). Cases: SHA-512, SHA3-256, HMAC-SHA256, KMAC128, SHAKE256 with a long
output, a SHA-256 pair, and an HMAC-SHA512 job aborted after its key request was accepted but
before the key store answered (the late response belongs to the aborted job and must not be
taken as the key of the next MAC job).
"""

import pyuvm

from model import hce_hash_model as hm
from eng_base_test import EngBaseTest


@pyuvm.test()
class EngAbortTest(EngBaseTest):
    SEED = 111

    async def follow(self):
        follow = [self.job(hm.MODE_SHA256, 100), self.job(hm.MODE_SHA3_512, 200),
                  self.job(hm.MODE_SHA256, 70, opcode=hm.OP_MAC, key=self.rand_bytes(24),
                           key_slot=7),
                  self.job(hm.MODE_KMAC256, 90, key=self.rand_bytes(40), key_slot=8),
                  self.job(hm.MODE_SHA512, 130)]
        follow += self.pair(hm.MODE_SHA256, 70, hm.MODE_SHA224, 10)
        await self.run_jobs(follow)

    async def abort_case(self, items, beats, pred=None, what=None):
        env = self.env
        sent = [d.beats_sent for d in env.dat_drv]
        accepted = env.job_drv.accepted
        lanes = {it.lane for it in items}
        await self.send(items)
        if pred is None:
            def pred():
                return (env.job_drv.accepted == accepted + len(items)
                        and all(env.dat_drv[ln].beats_sent >= sent[ln] + beats for ln in lanes))
            what = f"{beats} message beats of {len(items)} job lanes"
        ok = await env.wait_until(pred, 20000, what)
        if ok:
            await env.abort()
        await env.drain()
        await self.follow()

    async def body(self):
        env = self.env
        await self.abort_case([self.job(hm.MODE_SHA512, 2048)], 21)
        await self.abort_case([self.job(hm.MODE_SHA3_256, 1024)], 22)
        await self.abort_case([self.job(hm.MODE_SHA256, 1024, opcode=hm.OP_MAC,
                                        key=self.rand_bytes(20), key_slot=3)], 13)
        await self.abort_case([self.job(hm.MODE_KMAC128, 1024, key=self.rand_bytes(32),
                                        key_slot=1)], 30)
        await self.abort_case([self.job(hm.MODE_SHAKE256, 1500, out_len=3000)], 40)
        await self.abort_case(self.pair(hm.MODE_SHA256, 1024, hm.MODE_SHA256, 1500), 12)
        # Key response still owed at the abort: slow key store, abort right after the request.
        cfg = env.cfg
        cfg.key_latency_min, cfg.key_latency_max = 60, 80
        requests = env.key_rsp.requests
        await self.abort_case(
            [self.job(hm.MODE_SHA512, 600, opcode=hm.OP_MAC, key=self.rand_bytes(64),
                      key_slot=4)], 0,
            pred=lambda: env.key_rsp.requests > requests and env.key_rsp.busy(),
            what="a key request with its response still owed")
        cfg.key_latency_min, cfg.key_latency_max = 1, 12
        await self.follow()
