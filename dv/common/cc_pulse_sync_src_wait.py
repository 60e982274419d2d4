"""hce_pulse_sync: the source's wait for a sampled acknowledge after a source reset.

Rules checked (common-cell interface): after its reset the source waits two of its cycles for
a sampled acknowledge, and a transfer's destination pulse comes 2 to 3 destination cycles
after the source edge that starts it. The acknowledge crosses through ``hce_sync_2ff``, whose
output is its reset value until the second rising edge after the release (two edges of
latency in simulation): the first two source edges after the release of a source reset
therefore start no transfer, and an event taken on either of them is kept and starts its
transfer on the third. An event taken on the third or a later edge, with the cell idle,
starts it on the edge that takes it.

For each clock ratio, twelve times: with the cell idle (no event or pulse for a whole
transfer plus the latency bound, the destination long out of reset), the source alone is
reset (held for 1 to 4 of its rising edges), and one event is taken on source edge k after
the release, k drawn from 1 to 4 (1 and 2 in most cases). The start edge is the third source
edge after the release, or edge k when that is later. Counting each destination cycle with
dst_pulse_o high as one pulse, the test checks exactly one pulse after the release, shown on
the 2nd to 4th destination edge after the start edge (the latency bound of the spaced-event
test), none earlier. A slow source shows an early start most clearly: the fixed ratios
include sources 3 and 7 times slower than the destination. Clock ratios as in the
spaced-event test, with those two added.
"""

import bisect
import os

import cocotb
from cocotb.triggers import Timer

from cc_pulse import (LATENCY_MAX, LATENCY_MIN, now, quiet, quiet_ps, ratios, send, set_ratio,
                      src_cycles, start, transfer_ps)
from cc_util import rng_for

# Source edges after the release of a source reset that start no transfer: the acknowledge
# synchronizer shows a sample only after its second edge.
WAIT_EDGES = 2


async def reset_source(dut, cycles):
    """Hold the source reset for `cycles` source rising edges; return the release time."""
    dut.src_rst_ni.value = 0
    await src_cycles(dut, cycles)
    await Timer(100, unit="ps")
    dut.src_rst_ni.value = 1
    return now()


@cocotb.test(timeout_time=50, timeout_unit="ms")
async def pulse_sync_src_wait(dut):
    rng = rng_for(dut, salt=3)
    seed = int(os.environ.get("RANDOM_SEED", getattr(cocotb, "RANDOM_SEED", 1)))
    dut._log.info(f"random seed {seed} (cc_util.rng_for, salt 3)")
    sclk, dclk, mon = await start(dut, rng)
    errors = mon.errors
    cases = early = 0
    for sp, dp, jit in [(21000, 3000, 0), (30000, 10000, 200)] + ratios(rng):
        set_ratio(sclk, dclk, sp, dp, jit)
        xfer = transfer_ps(sp, dp, jit)
        qt = quiet_ps(sp, dp, jit)
        await Timer(xfer, unit="ps")
        for _ in range(12):
            if not await quiet(mon, now(), qt, 3 * xfer):
                errors.append(f"src {sp} dst {dp} ps: destination pulses without events at "
                              f"{now()} ps")
            before = len(mon.pulses)
            t_rel = await reset_source(dut, rng.randint(1, 4))
            k = rng.choice((1, 1, 2, 2, 3, 4))
            await src_cycles(dut, k - 1)
            taken = (await send(dut))[0]
            got_k = mon.src_edges_between(t_rel, taken)
            where = (f"src {sp} dst {dp} ps: source reset released at {t_rel} ps, event "
                     f"taken at {taken} ps (source edge {got_k} after the release)")
            if got_k != k:
                errors.append(f"{where}: the event was meant for source edge {k}")
                continue
            # The start edge: the third source edge after the release, or edge k if later.
            n_start = max(k, WAIT_EDGES + 1)
            while mon.src_edges_between(t_rel, now()) < n_start:
                await src_cycles(dut, 1)
            t_start = mon.src_edges[bisect.bisect_right(mon.src_edges, t_rel) + n_start - 1]
            if not await quiet(mon, taken, qt, 3 * xfer):
                errors.append(f"{where}: destination pulses still coming at {now()} ps")
            got = len(mon.pulses) - before
            if got != 1:
                errors.append(f"{where}: {got} destination pulses for one event")
            if got:
                edge = mon.edges_after(t_start, before)
                if edge < LATENCY_MIN:
                    early += 1
                if not LATENCY_MIN <= edge <= LATENCY_MAX:
                    errors.append(f"{where}: shown on destination edge {edge} after the start "
                                  f"edge at {t_start} ps (expected {LATENCY_MIN} to "
                                  f"{LATENCY_MAX}: no transfer starts before the third "
                                  f"source edge after the release)")
            cases += 1
    dut._log.info(f"{cases} source-reset cases checked, {early} shown before the start edge's "
                  f"latency")
    for e in errors[:20]:
        dut._log.error(e)
    assert not errors, f"{len(errors)} errors, first: {errors[0]}"
