"""Engine test: register parity of the core (par_inj_i), each group, ST_STATE_PARITY.

Per the RAS unit specification ("Parity of the core's registers", "Injection", "Acceptance
per injection"): an injection into a parity group of the core (the state bank, the chaining
registers, the block buffer, the precompute registers, the constant register) is applied at
the next write of the chosen word and reported done; the job on that core then ends with
ST_STATE_PARITY and no output, and the jobs after it are correct. In dual-lane mode an error
in one 32-bit half of a group with a parity bit per half ends only that half's job lane; the
other lane completes with its right digest. Each group is injected with PAR_INJ_CHECK,
PAR_INJ_DATA and PAR_INJ_TWO in turn, in long SHA-512, SHA-256 and SHA3-256 jobs. par_err_o
reports (one per job lane and pass) are counted and must match the injections' job lanes. The squeeze
unit's capture register (group CAPTURE) is injected in SHA-512, SHA3-256 and a pair's lane 1.
Expected values: hashlib through the reference model.
"""

import cocotb
import pyuvm
from cocotb.triggers import RisingEdge

from model import hce_hash_model as hm
from eng_base_test import EngBaseTest

BANK, CHAIN, BLKBUF, PRECOMP, CONST, CAPTURE = 0, 1, 2, 3, 4, 5
CHECK, DATA, TWO = 0, 1, 2


@pyuvm.test()
class EngRegParityTest(EngBaseTest):
    SEED = 158

    def configure(self, cfg):
        cfg.out_stall_prob = 0.1

    async def count_reports(self):
        while True:
            await RisingEdge(self.env.dut.clk_i)
            if int(self.env.dut.par_err_valid_o.value):
                lanes = (int(self.env.dut.par_err_o.value) >> 16) & 3  # core_par_err_t.lanes
                self.reports += bin(lanes).count("1")

    async def follow(self):
        items = [self.job(hm.MODE_SHA3_256, 200), self.job(hm.MODE_SHA512, 150)]
        items += self.pair(hm.MODE_SHA256, 120, hm.MODE_SHA224, 60)
        await self.run_jobs(items)

    async def case(self, items, beats, group, kind, word0, word1, bit_idx, lanes=None):
        env = self.env
        if kind == TWO and word1 == word0:
            word1 = (word0 + 1) % (25 if group == BANK else 8 if group in (CHAIN, CAPTURE)
                                   else 2 if group == PRECOMP else 16)
        if group == CONST:
            word1 = word0 = 0  # one word: PAR_INJ_TWO flips it once (word1 = word0)
        sent = env.dat_drv[0].beats_sent
        accepted = env.job_drv.accepted
        await self.send(items)
        ok = await env.wait_until(
            lambda: env.job_drv.accepted >= accepted + len(items) and
            env.dat_drv[0].beats_sent >= sent + beats,
            20000, f"{beats} message beats of {items[0].convert2string()}")
        if ok:
            hit = [e for e in env.sb.pending() if lanes is None or e.lane in lanes]
            print(f"cycle {env.cycle}: parity injection group {group} kind {kind} words "
                  f"{word0}/{word1} bit {bit_idx} into {len(hit)} job lane(s)", flush=True)
            self.expected_reports += len(hit)
            await env.inject_reg_parity(group, kind, word0, word1, bit_idx, hit)
        await env.drain()
        await self.follow()

    async def body(self):
        self.reports = 0
        self.expected_reports = 0
        cocotb.start_soon(self.count_reports())
        await self.follow()
        rng = self.rng
        for kind in (CHECK, DATA, TWO):
            await self.case([self.job(hm.MODE_SHA512, 2000)], 40, CHAIN, kind,
                            rng.randrange(8), rng.randrange(8), rng.randrange(64))
            await self.case([self.job(hm.MODE_SHA512, 2000)], 40, BLKBUF, kind,
                            rng.randrange(16), rng.randrange(16), rng.randrange(64))
            await self.case([self.job(hm.MODE_SHA512, 2000)], 40, PRECOMP, kind, 0, 1,
                            rng.randrange(64))
            # A lone lane-0 SHA-256 pass uses only the constant's lower half.
            await self.case([self.job(hm.MODE_SHA256, 1500)], 40, CONST, kind, 0, 0,
                            rng.randrange(32))
            await self.case([self.job(hm.MODE_SHA3_256, 1500)], 40, BLKBUF, kind,
                            rng.randrange(17), rng.randrange(17), rng.randrange(64))
            await self.case([self.job(hm.MODE_SHA3_256, 1500)], 40, BANK, kind,
                            rng.randrange(25), rng.randrange(25), rng.randrange(64))
            await self.case([self.job(hm.MODE_SHA512, 1500)], 40, CAPTURE, kind,
                            rng.randrange(8), rng.randrange(8), rng.randrange(64))
            await self.case([self.job(hm.MODE_SHA3_256, 1000)], 40, CAPTURE, kind,
                            rng.randrange(17), rng.randrange(17), rng.randrange(64))
        # Dual lane: an upper-half error ends lane 1 only; a lower-half one lane 0 only.
        await self.case(self.pair(hm.MODE_SHA256, 1500, hm.MODE_SHA256, 1500), 30, BLKBUF,
                        DATA, 3, 3, 32 + rng.randrange(32), lanes=(1,))
        await self.case(self.pair(hm.MODE_SHA256, 1500, hm.MODE_SHA224, 1500), 30, CHAIN,
                        CHECK, 2, 2, rng.randrange(32), lanes=(0,))
        await self.case(self.pair(hm.MODE_SHA256, 1500, hm.MODE_SHA256, 1500), 30, PRECOMP,
                        DATA, 1, 1, 32 + rng.randrange(32), lanes=(1,))
        await self.case(self.pair(hm.MODE_SHA256, 1500, hm.MODE_SHA224, 1500), 30, CAPTURE,
                        DATA, 5, 5, 32 + rng.randrange(32), lanes=(1,))
        # A bank lane's parity covers both halves: both lanes end.
        await self.case(self.pair(hm.MODE_SHA256, 1500, hm.MODE_SHA256, 1500), 30, BANK,
                        CHECK, 17, 17, 0)
        print(f"par_err_o reports: {self.reports}, job lanes injected: "
              f"{self.expected_reports}", flush=True)
        if self.reports != self.expected_reports:
            self.env.sb.error(f"{self.reports} par_err_o reports for "
                              f"{self.expected_reports} job lanes ended by an injection")
