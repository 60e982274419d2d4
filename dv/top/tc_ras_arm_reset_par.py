"""INJ_PAR of every core armed across a reset of the bus domain alone.

Programming model ("Reset of one domain alone") and RAS unit microarchitecture ("Injection",
"Crossing of the eclk RAMs' commands"); the checks are tc_ras_arm_reset_base's. With no job
running, INJ_PAR of every core is armed with GROUP BANK, KIND DATA, WORD0 0, BIT 3 (it reads
ARM 1, DONE 0: nothing has written the lane yet); then arst_ni alone is held low for 20 aclk
cycles with no traffic. Afterwards every INJ_PAR reads 0, the queues are set up again and
SHA-256 jobs of 200 bytes run on every queue: every job ends ST_OK with the digest of hashlib,
PAR_CNT and every counter read 0, RAS_CAUSE reads 0, the error log is empty and irq_err_o
stays low.
"""

import hce_ras_model as ram
from hce_tb_clock import HceClockCycles
from tc_ras_arm_reset_base import HceRasArmResetBase

BIT = 3
WORD0 = 0
SETTLE_CYCLES = 2000


class HceRasArmResetParTest(HceRasArmResetBase):
    """Parity injection armed across a bus-domain reset: nothing injected after it."""

    max_cycles = 40_000

    async def arm_body(self):
        env = self.env
        cores = range(env.cfg.num_cores)
        await self.arm_par_all(ram.PAR_GRP_BANK, ram.PAR_INJ_DATA, BIT, WORD0)
        await self.expect_armed([self.par_addr(c) for c in cores], "INJ_PAR before the reset")
        await self.bus_reset()
        await self.run_sha256(per_queue=8 // env.cfg.num_queues + 2)
        await HceClockCycles(env.clk, SETTLE_CYCLES)
        await self.expect_clean("after the bus reset", [self.par_addr(c) for c in cores])
        await env.driver.check_and_clear_irqs()
