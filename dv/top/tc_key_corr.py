"""One flipped bit in the key store, on a key's load and on a fetch: corrected and counted.

RAS unit microarchitecture ("Injection", "Counters", "Acceptance per injection": a single-bit
error is corrected and counted) and key store microarchitecture ("Scrubbing and errors"). The
key store case of tc_indep_ras_inject, one bit only, twice: with INJ_KEY armed for the next
write (then a 64-byte key is loaded into a random slot, so that the flipped bit is stored) and
for the next read (the key is loaded first, then the first fetch reads the flipped word), with
HMAC jobs on that slot from every queue and the continue policy. Every MAC ends ST_OK with the
library's output (the queue model and the digest scoreboard), INJ_KEY reads DONE,
CNT_KEY.CORR rises and CNT_KEY.UNCORR does not, and the error log stays empty (RAS_CTRL.LOG_CORR
is 0). tc_indep_ras_inject runs the same case among the other RAMs' but is an expected failure
as a whole; this test runs the key store's corrected errors alone.
"""

from tc_indep_ras_inject import HceIndepRasInjectTest


class HceKeyCorrTest(HceIndepRasInjectTest):
    """INJ_KEY with one bit, on the next write and on the next read."""

    max_cycles = 100_000

    async def body(self):
        env = self.env
        self.start()
        await self.setup_queues(sq_log2=4, cq_log2=4)
        await self.set_policy(False)
        for on_read in (False, True):
            await self._key_case(False, False, on_read)
            self.case_done(f"KEY one bit on the next {'read' if on_read else 'write'}")
        await env.driver.check_and_clear_irqs()
        self.report(f"{self.get_type_name()} ({env.cfg.name}): {env.cpl_sb.summary()}")
