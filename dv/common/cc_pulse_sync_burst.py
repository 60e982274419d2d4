"""hce_pulse_sync: pulses closer together than the spacing rule merge, but never vanish.

Rule checked (common-cell interface): pulses closer together than about four destination
cycles plus one source cycle may merge into one; a burst of 2 to 5 source pulses in
consecutive source cycles therefore gives at least one and at most as many destination pulses
as it had source pulses (each destination cycle with dst_pulse_o high counts as one), and
nothing comes out without a source pulse. Clock ratios as in the spaced-pulse test.
"""

import cocotb
from cocotb.triggers import Timer

from cc_pulse import ratios, send, start
from cc_util import rng_for


@cocotb.test(timeout_time=50, timeout_unit="ms")
async def pulse_sync_bursts(dut):
    rng = rng_for(dut, salt=1)
    sclk, dclk, mon = await start(dut, rng)
    errors = mon.errors
    bursts = 0
    for sp, dp, jit in ratios(rng):
        sclk.period_ps, dclk.period_ps = sp, dp
        sclk.jitter_ps = dclk.jitter_ps = jit
        await Timer(4 * max(sp, dp), unit="ps")
        gap = 4 * (dp + jit) + (sp + jit)
        for _ in range(20):
            n = rng.randint(2, 5)
            before = len(mon.pulses)
            await send(dut, n)
            await Timer(gap + 2 * dp, unit="ps")
            got = len(mon.pulses) - before
            if not 1 <= got <= n:
                errors.append(f"src {sp} dst {dp} ps: burst of {n} source pulses in "
                              f"consecutive source cycles gave {got} destination pulses "
                              f"(expected 1 to {n})")
            bursts += 1
    dut._log.info(f"{bursts} bursts checked")
    for e in errors[:20]:
        dut._log.error(e)
    assert not errors, f"{len(errors)} errors, first: {errors[0]}"
