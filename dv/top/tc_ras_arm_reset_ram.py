"""INJ_CTX, INJ_KEY and INJ_STACK armed across a reset of the bus domain alone.

Programming model ("Reset of one domain alone") and RAS unit microarchitecture ("Injection",
"Crossing of the eclk RAMs' commands"); the checks are tc_ras_arm_reset_base's. Twice, for
the next write and then for the next read: with every scrubber off and no job running, the
context store, key store and node stack injection registers are armed with two flipped bits
(each reads ARM 1, DONE 0), then arst_ni alone is held low for 20 aclk cycles with no traffic.
Afterwards the three registers read 0, and jobs that write and read each RAM run: a 64-byte
key loaded over the key port and HMAC-SHA-256 jobs on its slot (cryptography), a SHA-256
session of OP_INIT, OP_UPDATE and OP_FINAL (the context model), and a SHA-256 tree job of 16
leaves (the sequencer model). Every record is ST_OK, every counter and RAS_CAUSE read 0, the
error log is empty, the injection registers still read 0 (no DONE) and irq_err_o stays low.
"""

import tc_indep_ras_base as rb
from hce_tb_clock import HceClockCycles
from tc_ras_arm_reset_base import HceRasArmResetBase, secded_word

SECDED_DATA_BITS = 64
SETTLE_CYCLES = 2000
RAMS = ("CTX", "KEY", "STACK")


class HceRasArmResetRamTest(HceRasArmResetBase):
    """SECDED injections of the eclk RAMs armed across a bus-domain reset."""

    max_cycles = 120_000

    async def arm_body(self):
        env = self.env
        rng = env.rng
        addrs = [rb.INJ[r] for r in RAMS]
        for on_read in (False, True):
            what = f"next {'read' if on_read else 'write'}"
            await self.scrub_off()
            for addr in addrs:
                bit0 = rng.randrange(SECDED_DATA_BITS)
                bit1 = (bit0 + rng.randrange(1, SECDED_DATA_BITS)) % SECDED_DATA_BITS
                await env.csr.write(addr, secded_word(on_read, bit0, bit1))
            await self.expect_armed(addrs, f"{what}: before the reset")
            await self.bus_reset()
            for addr in addrs:
                value = await env.csr.read(addr)
                if value:
                    self.error(f"{what}: register 0x{addr:03x} reads 0x{value:08x} right "
                               f"after the bus reset, expected 0")
            await self.run_key_jobs()
            await self.run_ctx_jobs()
            await self.run_stack_jobs()
            await HceClockCycles(env.clk, SETTLE_CYCLES)
            await self.expect_clean(f"{what}: after the bus reset", addrs)
            await env.driver.check_and_clear_irqs()
