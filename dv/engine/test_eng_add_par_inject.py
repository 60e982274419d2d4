"""Engine test: parity injections into the registers whose parity is generated from a
carry-propagate adder's output (core microarchitecture, "Parity" and the register parity
table), in 64-bit and split (dual-lane) mode.

The parity of an adder's sum is stored in state bank lanes a (16), e (20) and 15,
in chaining word 0 of each shift register (words 0 and 4 of group CHAIN) and in the two
precompute registers (group PRECOMP). Per the RAS unit specification ("Injection",
"Acceptance per injection"), an injection into each of them must still end the job lanes
that read it with ST_STATE_PARITY and no output, and the jobs after it must be correct:

* bank lanes 15, 16 and 20 through ras_inj_valid_i (the parity bit inverted in the next round
  cycle) and through the register injection of group BANK (a parity or a data bit), in a long
  SHA-512 job and in a SHA-256 pair (a bank lane's parity covers both halves: both lanes end);
* chaining words 0 and 4 and precompute words 0 and 1, a parity bit and a data bit each, in a
  long SHA-512 job, and in a SHA-256 pair in the lower half (lane 0 ends, lane 1 completes)
  and the upper half (lane 1 ends, lane 0 completes).

Expected values: hashlib through the reference model; the scoreboard checks every status and
output. Seed: the class SEED and HCE_SEED (eng_base_test); watchdog: the base's cycle budget.
"""

import pyuvm

from model import hce_hash_model as hm
from eng_base_test import EngBaseTest

BANK, CHAIN, PRECOMP = 0, 1, 3
CHECK, DATA = 0, 1
LANE_15, LANE_A, LANE_E = 15, 16, 20


@pyuvm.test()
class EngAddParInjectTest(EngBaseTest):
    SEED = 171

    async def follow(self):
        items = [self.job(hm.MODE_SHA512, 150), self.job(hm.MODE_SHA3_256, 100)]
        items += self.pair(hm.MODE_SHA256, 120, hm.MODE_SHA224, 60)
        await self.run_jobs(items)

    async def started(self, items, beats):
        env = self.env
        sent = env.dat_drv[0].beats_sent
        accepted = env.job_drv.accepted
        await self.send(items)
        return await env.wait_until(
            lambda: env.job_drv.accepted >= accepted + len(items) and
            env.dat_drv[0].beats_sent >= sent + beats,
            20000, f"{beats} message beats of {items[0].convert2string()}")

    async def lane_case(self, items, beats, lane):
        """ras_inj_valid_i on a bank lane while the job runs."""
        if await self.started(items, beats):
            print(f"cycle {self.env.cycle}: bank lane {lane} parity flip (ras_inj)", flush=True)
            await self.env.inject_parity(lane, self.env.sb.pending())
        await self.env.drain()
        await self.follow()

    async def reg_case(self, items, beats, group, kind, word, bit_idx, lanes=None):
        """One register injection (group, kind, one word) while the job runs; the job lanes
        in `lanes` (None: all in the core) must end."""
        env = self.env
        if await self.started(items, beats):
            hit = [e for e in env.sb.pending() if lanes is None or e.lane in lanes]
            print(f"cycle {env.cycle}: group {group} kind {kind} word {word} bit {bit_idx} "
                  f"into {len(hit)} job lane(s)", flush=True)
            await env.inject_reg_parity(group, kind, word, word, bit_idx, hit)
        await env.drain()
        await self.follow()

    def sha512(self):
        return [self.job(hm.MODE_SHA512, 2000)]

    def sha256_pair(self):
        return self.pair(hm.MODE_SHA256, 1500, hm.MODE_SHA256, 1400)

    async def body(self):
        rng = self.rng
        await self.follow()
        for lane in (LANE_15, LANE_A, LANE_E):
            await self.lane_case(self.sha512(), 40, lane)
            await self.lane_case(self.sha256_pair(), 30, lane)
            for kind in (CHECK, DATA):
                await self.reg_case(self.sha512(), 40, BANK, kind, lane, rng.randrange(64))
                await self.reg_case(self.sha256_pair(), 30, BANK, kind, lane,
                                    rng.randrange(64))
        for group, words in ((CHAIN, (0, 4)), (PRECOMP, (0, 1))):
            for word in words:
                for kind in (CHECK, DATA):
                    await self.reg_case(self.sha512(), 40, group, kind, word, rng.randrange(64))
                    await self.reg_case(self.sha256_pair(), 30, group, kind, word,
                                        rng.randrange(32), lanes=(0,))
                    await self.reg_case(self.sha256_pair(), 30, group, kind, word,
                                        32 + rng.randrange(32), lanes=(1,))
