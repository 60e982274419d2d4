"""hce_pulse_sync: one destination pulse per spaced source pulse, latency, clock ratios.

Rules checked (common-cell interface): no destination pulse out of reset or without a source
pulse; a source pulse (one source cycle of src_pulse_i) spaced at least four destination
cycles plus one source cycle from the one before gives exactly one destination pulse of one
cycle, on the second to fourth destination edge after the source edge that took it (two
synchronizer flops, 3 to 4 cycles counted to the end of the output cycle). Clock ratios:
source faster, slower, near-equal, jittered, random.
"""

import cocotb
from cocotb.triggers import Timer

from cc_pulse import ratios, send, start
from cc_util import rng_for


@cocotb.test(timeout_time=50, timeout_unit="ms")
async def pulse_sync_spaced(dut):
    rng = rng_for(dut)
    sclk, dclk, mon = await start(dut, rng)
    errors = mon.errors
    singles = 0
    for sp, dp, jit in ratios(rng):
        sclk.period_ps, dclk.period_ps = sp, dp
        sclk.jitter_ps = dclk.jitter_ps = jit
        await Timer(4 * max(sp, dp), unit="ps")
        gap = 4 * (dp + jit) + (sp + jit)
        for _ in range(40):
            before = len(mon.pulses)
            t0 = (await send(dut))[0]
            await Timer(gap + rng.randint(0, 2 * dp), unit="ps")
            new = mon.pulses[before:]
            if len(new) != 1:
                errors.append(f"src {sp} dst {dp} ps: {len(new)} destination pulses for one "
                              f"source pulse at {t0} ps")
                continue
            # Destination edges from the taking source edge to the one showing the pulse.
            k = sum(1 for t in mon.edges[:new[0] + 1] if t > t0)
            if not 2 <= k <= 4:
                errors.append(f"src {sp} dst {dp} ps: pulse at {t0} ps shown after "
                              f"destination edge {k} (expected 2 to 4)")
            singles += 1
    dut._log.info(f"{singles} single pulses checked")
    for e in errors[:20]:
        dut._log.error(e)
    assert not errors, f"{len(errors)} errors, first: {errors[0]}"
