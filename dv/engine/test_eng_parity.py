"""Engine test: a state bank lane parity flip in the middle of a job (ras_inj_valid_i).

With one job in the engine and part of its message absorbed, ras_inj_valid_i flips the parity
of one state bank lane: ras_parity_err_o must pulse, the job must end with ST_STATE_PARITY and
no output (the architecture specification's reliability rules: a parity error ends the job on
that core; a job that ended in error writes no output), its stream still consumed, and the
jobs after it must give correct results (parity is generated again on every write). Cases:
SHA3-256 (lane 3), SHA-512 (lane 16), SHAKE128 with a long output (lane 0), HMAC-SHA256 in its
inner pass (lane 20) and KMAC256 (lane 24).
"""

import pyuvm

from model import hce_hash_model as hm
from eng_base_test import EngBaseTest


@pyuvm.test()
class EngParityTest(EngBaseTest):
    SEED = 120

    async def follow(self):
        items = [self.job(hm.MODE_SHA3_256, 300), self.job(hm.MODE_SHA512, 250),
                 self.job(hm.MODE_SHA256, 90, opcode=hm.OP_MAC, key=self.rand_bytes(32),
                          key_slot=6)]
        items += self.pair(hm.MODE_SHA256, 100, hm.MODE_SHA224, 40)
        await self.run_jobs(items)

    async def parity_case(self, item, beats, lane):
        env = self.env
        sent = env.dat_drv[0].beats_sent
        accepted = env.job_drv.accepted
        await self.send([item])
        ok = await env.wait_until(
            lambda: env.job_drv.accepted > accepted and env.dat_drv[0].beats_sent >= sent + beats,
            20000, f"{beats} message beats of {item.convert2string()}")
        if ok:
            await env.inject_parity(lane, env.sb.pending())
        await env.drain()
        await self.follow()

    async def body(self):
        await self.follow()
        await self.parity_case(self.job(hm.MODE_SHA3_256, 1000), 40, 3)
        await self.parity_case(self.job(hm.MODE_SHA512, 2000), 40, 16)
        await self.parity_case(self.job(hm.MODE_SHAKE128, 1200, out_len=2000), 60, 0)
        await self.parity_case(self.job(hm.MODE_SHA256, 800, opcode=hm.OP_MAC,
                                        key=self.rand_bytes(40), key_slot=2), 30, 20)
        await self.parity_case(self.job(hm.MODE_KMAC256, 900, key=self.rand_bytes(48),
                                        key_slot=3), 50, 24)
