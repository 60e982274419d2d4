"""hce_clk_gate: gated clock follows the enable of the previous cycle, without glitches.

Rules checked (common-cell interface): clk_o has a rising edge at a rising edge of clk_i
exactly when en_i or test_en_i was high in the cycle before it (an enable change launched from
a rising edge takes effect at the next rising edge); clk_o is never high while clk_i is low and
every clk_o high phase is a whole clk_i high phase (no glitch, no shortened pulse), also when
en_i changes at random points of the high phase; test_en_i forces the clock on.
"""

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import Edge, RisingEdge, Timer
from cocotb.utils import get_sim_time

from cc_util import rng_for

PERIOD_PS = 10000


@cocotb.test(timeout_time=20, timeout_unit="ms")
async def clk_gate_enable(dut):
    rng = rng_for(dut)
    errors = []
    gated_rises = []
    dut.en_i.value = 0
    dut.test_en_i.value = 0
    await Timer(1, unit="ns")
    cocotb.start_soon(Clock(dut.clk_i, PERIOD_PS, unit="ps").start(start_high=False))

    async def watch():
        """clk_o high only inside a clk_i high phase, and for all of it."""
        rise_at = None
        while True:
            await Edge(dut.clk_o)
            now = get_sim_time("ps")
            v = dut.clk_o.value
            if not v.is_resolvable:
                errors.append(f"clk_o is {v} at {now} ps")
                continue
            if int(v):
                rise_at = now
                gated_rises.append(now)
                if int(dut.clk_i.value) != 1:
                    errors.append(f"clk_o rose with clk_i low at {now} ps")
            else:
                if int(dut.clk_i.value) != 0:
                    errors.append(f"clk_o fell while clk_i is high at {now} ps (short pulse)")
                if rise_at is not None and now - rise_at < PERIOD_PS // 2:
                    errors.append(f"clk_o high phase of {now - rise_at} ps at {now} ps")

    cocotb.start_soon(watch())
    await RisingEdge(dut.clk_i)
    enabled = 0          # en_i | test_en_i driven in the cycle now ending
    checked = 0
    for cyc in range(2000):
        before = len(gated_rises)
        await RisingEdge(dut.clk_i)
        await Timer(1, unit="ps")
        rose = len(gated_rises) > before
        if rose != bool(enabled):
            errors.append(f"cycle {cyc}: clk_o {'rose' if rose else 'did not rise'} with the "
                          f"enable of the cycle before at {enabled}")
        checked += 1
        # Launch the next enable just after the edge, as a flop of clk_i would.
        en = int(rng.random() < 0.5)
        ten = int(rng.random() < 0.1)
        await Timer(rng.randint(50, 400), unit="ps")
        dut.en_i.value = en
        dut.test_en_i.value = ten
        # Within the high phase, a glitch on en_i must not reach clk_o.
        if rng.random() < 0.3:
            await Timer(rng.randint(100, PERIOD_PS // 2 - 1000), unit="ps")
            dut.en_i.value = 1 - en
            await Timer(200, unit="ps")
            dut.en_i.value = en
        enabled = en | ten
    dut._log.info(f"{checked} cycles, {len(gated_rises)} gated clock edges")
    for e in errors[:20]:
        dut._log.error(e)
    assert not errors, f"{len(errors)} errors, first: {errors[0]}"
