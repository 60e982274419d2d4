"""Random traffic behind a memory that takes W long before AW.

HceRandomTrafficTest with the write subordinate in its "w_early" mode: after every AW
handshake AWREADY stays low for 20 to 60 aclk cycles, while W beats are taken as they come, so
the write DMA's W bursts run ahead of their addresses as far as it allows. The bound checkers
and the write model check W order and the lead; the test fails unless some W burst began
before its AW, so it cannot pass without the case it is for.
"""

from tc_random_traffic import HceRandomTrafficTest


class HceTrafficWEarlyTest(HceRandomTrafficTest):
    """Random traffic; AW held after every handshake, W taken at once."""

    async def body(self):
        env = self.env
        env.wr.set_aw_mode("w_early")
        await super().body()
        name = self.get_type_name()
        self.report(f"{name} ({env.cfg.name}): at most {env.wr.w_lead_max} W bursts begun "
                    f"ahead of their AW")
        if env.wr.w_lead_max < 1:
            env.driver.errors.append(f"{name}: no W burst began before its AW handshake")
