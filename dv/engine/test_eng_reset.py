"""Engine test: rst_ni asserted in the middle of a block, and during output, then normal work.

The engine starts from random state (the harness seeds Verilator's random initial values), is
reset, runs jobs; rst_ni is then asserted while a job is in the middle of a block (SHA-256,
HMAC-SHA512, a SHA-256 pair) and while a SHAKE256 job is sending a long output. After each reset
normal jobs must give correct results.
"""

import pyuvm

from model import hce_hash_model as hm
from eng_base_test import EngBaseTest


@pyuvm.test()
class EngResetTest(EngBaseTest):
    SEED = 112

    async def follow(self):
        items = [self.job(hm.MODE_SHA256, 60), self.job(hm.MODE_SHA3_256, 140),
                 self.job(hm.MODE_SHA384, 200, opcode=hm.OP_MAC, key=self.rand_bytes(48),
                          key_slot=2),
                 self.job(hm.MODE_CSHAKE128, 30, n=b"N", s=b"S", out_len=200)]
        items += self.pair(hm.MODE_SHA256, 10, hm.MODE_SHA256, 100)
        await self.run_jobs(items)

    async def reset_when(self, items, pred, what):
        env = self.env
        await self.send(items)
        await env.wait_until(pred, 20000, what)
        await env.reset_dut(self.rng.randrange(1, 6))
        await self.follow()

    async def body(self):
        env = self.env
        await self.follow()
        sent = env.dat_drv[0].beats_sent
        await self.reset_when([self.job(hm.MODE_SHA256, 1024)],
                              lambda: env.dat_drv[0].beats_sent >= sent + 12, "12 beats")
        sent = env.dat_drv[0].beats_sent
        await self.reset_when([self.job(hm.MODE_SHA512, 2000, opcode=hm.OP_MAC,
                                        key=self.rand_bytes(64), key_slot=9)],
                              lambda: env.dat_drv[0].beats_sent >= sent + 25, "25 beats")
        sent = [d.beats_sent for d in env.dat_drv]
        await self.reset_when(self.pair(hm.MODE_SHA256, 900, hm.MODE_SHA224, 800),
                              lambda: min(env.dat_drv[0].beats_sent - sent[0],
                                          env.dat_drv[1].beats_sent - sent[1]) >= 11,
                              "11 beats on both lanes")
        beats = env.out_mon.beats
        await self.reset_when([self.job(hm.MODE_SHAKE256, 300, out_len=4000)],
                              lambda: env.out_mon.beats >= beats + 30, "30 output beats")
