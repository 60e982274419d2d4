"""Engine test: a data bit of a state bank lane flips in a register (an upset, not injected).

The bench's build (test_engine.py, build engine_upset) makes the bank's lane registers
(hce_core_bank.lane_q_o) writable: in the middle of a job, in a cycle where the lane is in use
(hce_core_bank.chk_en_i), the test inverts one data bit of one lane register; the register
keeps the flipped value until its next write, as an upset would. The existing lane check
must report it: ras_parity_err_o pulses and the job ends with ST_STATE_PARITY and no output
(the core specification, "Parity": a flipped data bit in any lane, in any cycle, is caught);
the jobs after it give correct results. Cases: SHA-512 lanes a (16), e (20) and 15, which take
the SHA-2 adder outputs, in a round cycle right after their write; SHA-256 lane a; a dual-lane
SHA-256 pair (lane e, both job lanes end); SHA-512 lane b (17, a moved lane); SHA3-256 lane 3
and SHAKE256 lane 24 in Keccak round cycles. The core checker's rule that a parity error needs
an injection (hce_core_chk, inj_seen_q) is told of each upset.
"""

import pyuvm
from cocotb.triggers import FallingEdge, RisingEdge

from model import hce_hash_model as hm
from eng_base_test import EngBaseTest

LANE_W = 64
WAIT_CYCLES = 20000  # for the job to reach a cycle that uses the lane
# A Keccak pass runs its rounds in a row; a SHA-2 pass spends the first cycles of a block in
# its start and the last ones in the chaining update: upset only while the rounds run.
ROUND_SETTLE = 3  # cycles that the lane must have been in use before the upset


@pyuvm.test()
class EngBankUpsetTest(EngBaseTest):
    SEED = 140

    def bank(self):
        return self.env.dut.u_core.u_dp.u_bank

    def note_upset(self):
        """The upset counts as a parity fault for the environment and for hce_core_chk."""
        self.env.parity_injections += 1
        self.env.dut.u_core.u_hce_core_chk.inj_seen_q.value = 1

    async def upset(self, lane, bit, entries):
        """Flip data bit `bit` of bank lane `lane` in a cycle where the lane has been in use
        for ROUND_SETTLE cycles; `entries` (the job lanes in the core) must end with
        ST_STATE_PARITY and no output. Returns whether the flip was made."""
        bank = self.bank()
        dut = self.env.dut
        in_use = 0
        for _ in range(WAIT_CYCLES):
            await FallingEdge(dut.clk_i)
            if (int(bank.chk_en_i.value) >> lane) & 1:
                in_use += 1
            else:
                in_use = 0
            if in_use >= ROUND_SETTLE:
                self.env.sb.expect_status(entries, hm.ST_STATE_PARITY)
                self.note_upset()
                value = int(bank.lane_q_o.value)
                bank.lane_q_o.value = value ^ (1 << (lane * LANE_W + bit))
                await RisingEdge(dut.clk_i)
                return True
        self.env.sb.error(f"bank lane {lane} not in use within {WAIT_CYCLES} cycles")
        return False

    async def follow(self):
        items = [self.job(hm.MODE_SHA3_256, 200), self.job(hm.MODE_SHA512, 150)]
        items += self.pair(hm.MODE_SHA256, 70, hm.MODE_SHA224, 40)
        await self.run_jobs(items)

    async def upset_case(self, items, beats, lane, bit):
        env = self.env
        sent = env.dat_drv[0].beats_sent
        accepted = env.job_drv.accepted
        await self.send(items)
        ok = await env.wait_until(
            lambda: env.job_drv.accepted >= accepted + len(items) and
            env.dat_drv[0].beats_sent >= sent + beats,
            20000, f"{beats} message beats of {items[0].convert2string()}")
        if ok:
            await self.upset(lane, bit, env.sb.pending())
        await env.drain()
        await self.follow()

    async def body(self):
        await self.follow()
        await self.upset_case([self.job(hm.MODE_SHA512, 2000)], 40, 16, 5)
        await self.upset_case([self.job(hm.MODE_SHA512, 2000)], 40, 20, 63)
        await self.upset_case([self.job(hm.MODE_SHA512, 2000)], 40, 15, 33)
        await self.upset_case([self.job(hm.MODE_SHA256, 1000)], 30, 16, 40)
        await self.upset_case(self.pair(hm.MODE_SHA256, 900, hm.MODE_SHA256, 900), 30, 20, 2)
        await self.upset_case([self.job(hm.MODE_SHA512, 2000)], 40, 17, 12)
        await self.upset_case([self.job(hm.MODE_SHA3_256, 1500)], 40, 3, 7)
        await self.upset_case([self.job(hm.MODE_SHAKE256, 1500, out_len=500)], 40, 24, 60)
