"""hce_pulse_sync: a reset of either domain alone gives no destination pulse.

Rule checked (common-cell interface): a destination pulse is the event of a source pulse, so
none comes out without one: after an odd number of spaced source pulses since the last source
reset (so the source toggle is left high), a reset of the source domain alone, and then of the destination domain alone,
each held for three of its own cycles while the other domain runs, gives no dst_pulse_o; a
spaced source pulse after each reset still gives exactly one. Clock ratios as in the
spaced-pulse test.
"""

import cocotb
from cocotb.triggers import RisingEdge, Timer

from cc_pulse import ratios, send, start
from cc_util import rng_for


async def reset_one(dut, clk, rst, cycles=3):
    rst.value = 0
    for _ in range(cycles):
        await RisingEdge(clk)
    await Timer(100, unit="ps")
    rst.value = 1


@cocotb.test(timeout_time=50, timeout_unit="ms")
async def pulse_sync_reset_alone(dut):
    rng = rng_for(dut, salt=2)
    sclk, dclk, mon = await start(dut, rng)
    errors = mon.errors
    since_src_reset = 0          # source pulses since the last source reset: toggle parity
    for sp, dp, jit in ratios(rng):
        sclk.period_ps, dclk.period_ps = sp, dp
        sclk.jitter_ps = dclk.jitter_ps = jit
        gap = 4 * (dp + jit) + (sp + jit) + 2 * dp
        await Timer(4 * max(sp, dp), unit="ps")
        for side, clk, rst in (("source", dut.src_clk_i, dut.src_rst_ni),
                               ("destination", dut.dst_clk_i, dut.dst_rst_ni)):
            sent = rng.choice([1, 3]) if since_src_reset % 2 == 0 else rng.choice([2, 4])
            since_src_reset += sent
            for _ in range(sent):
                await send(dut)
                await Timer(gap, unit="ps")
            before = len(mon.pulses)
            await reset_one(dut, clk, rst)
            if side == "source":
                since_src_reset = 0
            await Timer(gap, unit="ps")
            got = len(mon.pulses) - before
            if got:
                errors.append(f"src {sp} dst {dp} ps: {got} destination pulses from a reset of "
                              f"the {side} domain alone after {sent} source pulses")
            before = len(mon.pulses)
            await send(dut)
            since_src_reset += 1
            await Timer(gap, unit="ps")
            if len(mon.pulses) - before != 1:
                errors.append(f"src {sp} dst {dp} ps: {len(mon.pulses) - before} destination "
                              f"pulses for one source pulse after the {side} reset")
    for e in errors[:20]:
        dut._log.error(e)
    assert not errors, f"{len(errors)} errors, first: {errors[0]}"
