"""Late, reordered write responses behind a memory whose AWREADY waits for WVALID.

HceWriteStressTest (write responses 800 to 4,000 cycles late and out of order, outputs cut
into short bursts, every write slot in flight) with the write subordinate in its "wait_w"
mode: an AW is taken only once a beat of its W burst has been taken (AMBA AXI and ACE Protocol
Specification, section A3.3.1). A manager that waits for AWREADY before WVALID hangs; the
driver's idle limit ends the test.
"""

from tc_write_stress import HceWriteStressTest


class HceWriteStressAwWaitsWTest(HceWriteStressTest):
    """Write stress; AWREADY only after the burst's W has begun."""

    async def body(self):
        env = self.env
        env.wr.set_aw_mode("wait_w")
        await super().body()
        self.report(f"{self.get_type_name()} ({env.cfg.name}): at most {env.wr.w_lead_max} W "
                    f"bursts begun ahead of their AW")
