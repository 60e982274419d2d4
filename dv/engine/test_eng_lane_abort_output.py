"""Engine test: abort of one job lane while that lane's output is being sent.

Per the engine job interface (architecture specification, "Engine job interface and dual-lane
pairing", Abort), bit l of abort_i ends lane l's job; a job whose output is open ends its output
stream with a last beat, every byte after the beat already offered at the abort is zero, and
its status is ST_ABORTED, while the other lane's job goes on and completes with its right
digest. Cases, with heavy output backpressure: a SHA-256 pair whose short lane-0 job is cut
in its digest while lane 1 still absorbs (abort bit 0 alone), the mirror case for lane 1 (bit 1
alone), and a SHA-224 lane cut beside a SHA-256 lane. Normal work follows each case.
Expected values: hashlib through the reference model.
"""

import pyuvm

from model import hce_hash_model as hm
from eng_base_test import EngBaseTest


@pyuvm.test()
class EngLaneAbortOutputTest(EngBaseTest):
    SEED = 157

    def configure(self, cfg):
        cfg.out_stall_prob = 0.8

    async def lane_cut(self, items, lane, out_bytes):
        env = self.env
        await self.send(items)
        target = items[lane]

        def cut_point():
            pkt = env.out_mon.packet
            return (pkt is not None and pkt.lane == lane and len(pkt.data) >= out_bytes
                    and env.sb.output_entry(pkt.lane) is not None
                    and env.sb.output_entry(pkt.lane).item is target)

        ok = await env.wait_until(cut_point, 40000, f"{out_bytes} output bytes of lane {lane}, "
                                  f"{target.convert2string()}")
        if ok:
            print(f"cycle {env.cycle}: abort_i = {1 << lane:#04b} during lane {lane}'s output",
                  flush=True)
            await self.abort_lanes(1 << lane)
        await env.drain()
        await self.after_abort()

    async def body(self):
        await self.lane_cut(self.pair(hm.MODE_SHA256, 0, hm.MODE_SHA256, 2500), 0, 8)
        await self.lane_cut(self.pair(hm.MODE_SHA256, 2500, hm.MODE_SHA256, 10), 1, 16)
        await self.lane_cut(self.pair(hm.MODE_SHA224, 40, hm.MODE_SHA256, 1800), 0, 8)
        await self.lane_cut(self.pair(hm.MODE_SHA256, 1800, hm.MODE_SHA224, 70), 1, 8)
