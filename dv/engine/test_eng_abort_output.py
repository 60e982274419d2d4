"""Engine test: abort_i while a job's output is being sent, then normal work.

With output backpressure heavy, abort_i is pulsed after some output beats of a job have been
accepted: that job lane must end its output stream with a last beat, the bytes sent before the
abort must be the expected ones, every byte after the beat already offered at the abort must be
zero (no engine data after an abort, as the architecture specification's abort rule says), and
its status must be ST_ABORTED; any other job lane in the engine ends with ST_ABORTED and no
output. Cases: SHAKE256 with a 3000-byte output (cut inside the first rate block and after a
re-permutation), SHAKE128 with 1000 bytes, KMACXOF256 with 600 bytes, a SHA-512 digest, and
a SHA-256 pair with an empty lane-0 message cut during lane 0's digest while lane 1 still
absorbs. Normal jobs follow each abort.
"""

import pyuvm

from model import hce_hash_model as hm
from eng_base_test import EngBaseTest


@pyuvm.test()
class EngAbortOutputTest(EngBaseTest):
    SEED = 118

    def configure(self, cfg):
        cfg.out_stall_prob = 0.7

    async def follow(self):
        items = [self.job(hm.MODE_SHAKE256, 50, out_len=300), self.job(hm.MODE_SHA512, 200),
                 self.job(hm.MODE_SHA256, 70, opcode=hm.OP_MAC, key=self.rand_bytes(24),
                          key_slot=7)]
        items += self.pair(hm.MODE_SHA256, 30, hm.MODE_SHA224, 90)
        await self.run_jobs(items)

    async def cut_case(self, items, out_bytes):
        env = self.env
        await self.send(items)
        target = items[0]

        def cut_point():
            pkt = env.out_mon.packet
            return (pkt is not None and len(pkt.data) >= out_bytes
                    and env.sb.output_entry(pkt.lane) is not None
                    and env.sb.output_entry(pkt.lane).item is target)

        ok = await env.wait_until(cut_point, 40000, f"{out_bytes} output bytes of "
                                  f"{target.convert2string()}")
        if ok:
            await env.abort()
        await env.drain()
        await self.follow()

    async def body(self):
        await self.cut_case([self.job(hm.MODE_SHAKE256, 100, out_len=3000)], 40)
        await self.cut_case([self.job(hm.MODE_SHAKE256, 20, out_len=3000)], 400)
        await self.cut_case([self.job(hm.MODE_SHAKE128, 300, out_len=1000)], 16)
        await self.cut_case([self.job(hm.MODE_KMACXOF256, 200, key=self.rand_bytes(32),
                                      key_slot=2, out_len=600)], 100)
        await self.cut_case([self.job(hm.MODE_SHA512, 500)], 24)
        await self.cut_case(self.pair(hm.MODE_SHA256, 0, hm.MODE_SHA256, 3000), 8)
