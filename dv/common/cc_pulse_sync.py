"""hce_pulse_sync: one destination pulse per spaced source event, latency, clock ratios.

Rules checked (common-cell interface): no destination pulse out of reset or without a source
event; a source event (one source cycle of src_pulse_i) taken while the cell is idle, that is
at least a whole transfer (8 destination plus 8 source cycles at the longest jittered
periods, plus a random 0 to 2 destination and 0 to 1 source periods) after the event before,
gives exactly one destination pulse of one cycle within that gap. Latency: the destination
edges later than the source edge that took the event are counted, up to and including the
edge after which dst_pulse_o is seen high; the count must be 2 to 4 (the interface states 2
to 3 destination cycles from the source edge that starts the transfer, the third for a
synchronizer flop that resolves late; the test allows one edge more). Clock ratios: source
faster, slower, near-equal, jittered, random.
"""

import cocotb
from cocotb.triggers import Timer

from cc_pulse import (LATENCY_MAX, LATENCY_MIN, ratios, send, set_ratio, start,
                      transfer_ps)
from cc_util import rng_for


@cocotb.test(timeout_time=50, timeout_unit="ms")
async def pulse_sync_spaced(dut):
    rng = rng_for(dut)
    sclk, dclk, mon = await start(dut, rng)
    errors = mon.errors
    singles = 0
    for sp, dp, jit in ratios(rng):
        set_ratio(sclk, dclk, sp, dp, jit)
        gap = transfer_ps(sp, dp, jit)
        await Timer(gap, unit="ps")
        for _ in range(40):
            before = len(mon.pulses)
            t0 = (await send(dut))[0]
            await Timer(gap + rng.randint(0, 2 * dp) + rng.randint(0, sp), unit="ps")
            got = len(mon.pulses) - before
            if got != 1:
                errors.append(f"src {sp} dst {dp} ps: {got} destination pulses for one "
                              f"source event at {t0} ps")
                continue
            k = mon.edges_after(t0, before)
            if not LATENCY_MIN <= k <= LATENCY_MAX:
                errors.append(f"src {sp} dst {dp} ps: event at {t0} ps shown after "
                              f"destination edge {k} (expected {LATENCY_MIN} to "
                              f"{LATENCY_MAX})")
            singles += 1
    dut._log.info(f"{singles} single events checked")
    for e in errors[:20]:
        dut._log.error(e)
    assert not errors, f"{len(errors)} errors, first: {errors[0]}"
