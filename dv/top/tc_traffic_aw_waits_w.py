"""Random traffic behind a memory whose AWREADY waits for WVALID.

HceRandomTrafficTest (every queue, every OP_HASH mode, random lengths, backpressure on every
channel) with the write subordinate in its "wait_w" mode: an AW is taken only once a beat of
its W burst has been taken, as AXI4 lets a subordinate do (AMBA AXI and ACE Protocol
Specification, section A3.3.1). A manager that holds WVALID until its AW handshake never gets
AWREADY: the driver's idle limit (40,000 aclk cycles without a record) ends the test as a hang.
The bound checkers and the write model check that W bursts follow AW order and begin at most
two bursts ahead of their AW.
"""

from tc_random_traffic import HceRandomTrafficTest


class HceTrafficAwWaitsWTest(HceRandomTrafficTest):
    """Random traffic; AWREADY only after the burst's W has begun."""

    async def body(self):
        env = self.env
        env.wr.set_aw_mode("wait_w")
        await super().body()
        self.report(f"{self.get_type_name()} ({env.cfg.name}): {env.wr.aw_taken} AWs, each "
                    f"after its W began; at most {env.wr.w_lead_max} W bursts begun ahead of "
                    f"their AW")
