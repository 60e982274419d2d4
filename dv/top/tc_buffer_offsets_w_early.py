"""Buffers at every beat offset behind a memory that takes W long before AW.

HceBufferOffsetsTest (sources and outputs at every byte offset of a beat, across pages and
bursts) with the write subordinate in its "w_early" mode: AWREADY low for 20 to 60 aclk cycles
after every AW handshake, W taken at once. The test fails unless some W burst began before its
AW handshake.
"""

from tc_buffer_offsets import HceBufferOffsetsTest


class HceBufferOffsetsWEarlyTest(HceBufferOffsetsTest):
    """Every beat offset; AW held after every handshake, W taken at once."""

    async def body(self):
        env = self.env
        env.wr.set_aw_mode("w_early")
        await super().body()
        name = self.get_type_name()
        self.report(f"{name} ({env.cfg.name}): at most {env.wr.w_lead_max} W bursts begun "
                    f"ahead of their AW")
        if env.wr.w_lead_max < 1:
            env.driver.errors.append(f"{name}: no W burst began before its AW handshake")
