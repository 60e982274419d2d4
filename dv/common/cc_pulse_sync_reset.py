"""hce_pulse_sync: a reset of one domain alone, while idle or during a transfer.

Rules checked (common-cell interface): a reset of either domain alone gives no destination
pulse by itself; an event in flight across a reset of one domain alone is dropped or
delivered once, never duplicated; an event sent after the reset is not lost, except as the
interface allows near the release. For each clock ratio and each domain, twelve times:
- idle: with the cell quiet, that domain alone is reset (held for 1 to 4 of its own rising
  edges while the other domain runs);
- in flight: 1 to 3 events are sent (gaps as in the burst test), then that domain alone is
  reset at a random time up to a whole transfer after the last event, or 0 to 4 destination
  cycles after the first destination pulse that follows it (the part of the handshake where
  the destination has shown the event and the source request is still high).
After the release one more event is sent. After a destination reset it comes 0 to 3 of the
longer clock periods, or 0 to a whole transfer, later (drawn at random). After a source
reset it is taken, in half the cases, within the window of the interface, the first
W = 2 + 3 x (destination period / source period) source cycles (rounded down, at the longest
destination and shortest source period the jitter allows; half of these in the first four
source cycles), and in the
other half on source edge W + 1 to W + 4 after the release, or up to a whole transfer later
still. The test then waits until neither an event nor a pulse has been seen for a whole
transfer plus the latency bound. Counting each destination cycle with dst_pulse_o high as
one pulse, it checks:
- no pulse before the first event of the case (so none from an idle reset);
- never more pulses than events since the first event of the case (an event accepted before
  a reset may still be delivered after it, as the start of a new transfer);
- at least one pulse on the second or a later destination edge after the event sent after
  the reset, with two exceptions, both counted and reported:
  - the event was taken before the first destination edge after the release of a
    destination reset: the destination then finds its request already high and may drop it
    (only the first two checks apply);
  - the event was taken on one of the first W source edges after the release of a source
    reset that came after the case's first event: it may merge into the transfer that
    started before the reset and be shown before it, so at least one pulse must have been
    shown since the case's first event.
  After an idle source reset no transfer is under way, and the event must be shown after it.
- the run sent events both within and after the source-reset window (or the window checks
  did not run).
Clock ratios as in the spaced-event test.
"""

import cocotb
from cocotb.triggers import First, RisingEdge, Timer

from cc_pulse import (LATENCY_MIN, now, quiet, quiet_ps, ratios, send, set_ratio,
                      src_cycles, start, transfer_ps)
from cc_util import rng_for

# Destination edges after the release of a destination reset before an event must be
# delivered: a request that rises before the destination has sampled it once after the reset
# is one the destination finds already high, which the interface allows it to drop.
ARM_EDGES = 1


def src_window(sp, dp, jit):
    """Source edges after the release of a source reset within which an event may merge into
    a transfer that started before the reset: 2 + 3 x (destination period / source period)
    in the interface, taken here at the longest destination and the shortest source period
    the jitter allows."""
    return 2 + 3 * (dp + 2 * jit) / (sp - 2 * jit)


async def reset_one(rst, clk, cycles):
    """Hold the active-low reset rst for `cycles` rising edges of clk."""
    rst.value = 0
    for _ in range(cycles):
        await RisingEdge(clk)
    await Timer(100, unit="ps")
    rst.value = 1


async def events(dut, rng, n, xfer):
    """Send n events with random gaps; return the taking edge times."""
    taken = await send(dut)
    for _ in range(n - 1):
        kind = rng.randrange(3)
        if kind == 1:
            await src_cycles(dut, rng.randint(1, 3))
        elif kind == 2:
            await Timer(rng.randint(0, xfer), unit="ps")
        taken += await send(dut)
    return taken


async def after_pulse(dut, mon, xfer, dst_cycles):
    """Wait for the next destination pulse (at most one transfer), then dst_cycles edges."""
    seen = len(mon.pulses)
    deadline = now() + xfer
    while len(mon.pulses) == seen and now() < deadline:
        await First(RisingEdge(dut.dst_clk_i), Timer(deadline - now() + 1, unit="ps"))
        await Timer(1, unit="ps")
    for _ in range(dst_cycles):
        await RisingEdge(dut.dst_clk_i)
    await Timer(100, unit="ps")


@cocotb.test(timeout_time=50, timeout_unit="ms")
async def pulse_sync_reset_alone(dut):
    rng = rng_for(dut, salt=2)
    sclk, dclk, mon = await start(dut, rng)
    errors = mon.errors
    cases = early_events = early_drops = 0
    src_inside = src_outside = merge_events = merged = 0
    for sp, dp, jit in ratios(rng):
        set_ratio(sclk, dclk, sp, dp, jit)
        xfer = transfer_ps(sp, dp, jit)
        qt = quiet_ps(sp, dp, jit)
        await Timer(xfer, unit="ps")
        for _ in range(12):
            for side, clk, rst in (("source", dut.src_clk_i, dut.src_rst_ni),
                                   ("destination", dut.dst_clk_i, dut.dst_rst_ni)):
                for when in ("idle", "in flight", "after pulse"):
                    before = len(mon.pulses)
                    n = 0 if when == "idle" else rng.randint(1, 3)
                    taken = await events(dut, rng, n, xfer) if n else []
                    if when == "in flight":
                        await Timer(rng.randint(0, xfer), unit="ps")
                    elif when == "after pulse":
                        await after_pulse(dut, mon, xfer, rng.randint(0, 4))
                    t_rst = now()
                    await reset_one(rst, clk, rng.randint(1, 4))
                    t_rel = now()
                    win = int(src_window(sp, dp, jit))
                    if side == "source":
                        # Half the events inside the window (half of these in its first
                        # four source cycles, where the acknowledge of the transfer under way
                        # is still high), half after it: just after its end or up to a whole
                        # transfer later.
                        if rng.random() < 0.5:
                            top = win - 1 if rng.random() < 0.5 else min(3, win - 1)
                            await src_cycles(dut, rng.randint(0, top))
                        else:
                            await src_cycles(dut, win + rng.randint(0, 3))
                            if rng.random() < 0.5:
                                await Timer(rng.randint(0, xfer), unit="ps")
                    elif rng.random() < 0.5:
                        await Timer(rng.randint(0, 3 * max(sp, dp)), unit="ps")
                    else:
                        await Timer(rng.randint(0, xfer), unit="ps")
                    last = (await send(dut))[0]
                    # Destination edges from the release to the event: the destination needs
                    # one edge to sample the request low; an event before that is one the
                    # destination finds already high.
                    armed = side == "source" or mon.edges_between(t_rel, last) >= ARM_EDGES
                    # Source edges from the release up to the one that took the event.
                    k = mon.src_edges_between(t_rel, last)
                    inside = side == "source" and k <= win
                    # Only a transfer that started before the reset can take the event.
                    merge = inside and n > 0
                    where = (f"src {sp} dst {dp} ps: {side} reset at {t_rst} ps {when} after "
                             f"{n} events, released at {t_rel} ps, one event at {last} ps "
                             f"(source edge {k} after the release)")
                    if not await quiet(mon, last, qt, 3 * xfer):
                        errors.append(f"{where}: destination pulses still coming at {now()} ps")
                    first = taken[0] if taken else last
                    early = len(mon.pulses) - before - mon.count_since(first, 1)
                    got = len(mon.pulses) - before
                    if early:
                        errors.append(f"{where}: {early} destination pulses before the first "
                                      f"event")
                    if got > n + 1:
                        errors.append(f"{where}: {got} destination pulses for {n + 1} events")
                    shown = mon.count_since(last, LATENCY_MIN) >= 1
                    if side == "source":
                        if inside:
                            src_inside += 1
                        else:
                            src_outside += 1
                    if not armed:
                        early_events += 1
                        if not shown:
                            early_drops += 1
                    elif merge:
                        merge_events += 1
                        if not shown:
                            merged += 1
                            # Merged into the transfer under way: that transfer is shown.
                            if mon.count_since(first, 1) < 1:
                                errors.append(f"{where}: no destination pulse for the events "
                                              f"before and after the reset")
                    elif not shown:
                        errors.append(f"{where}: no destination pulse for the event after the "
                                      f"reset")
                    cases += 1
    dut._log.info(f"{cases} reset cases checked; {early_events} events within {ARM_EDGES} "
                  f"destination edges of a destination reset release, {early_drops} dropped; "
                  f"source reset: {src_inside} events within the window "
                  f"({merge_events} with a transfer started before the reset, {merged} shown "
                  f"only before the event), {src_outside} after it")
    # Both sides of the window must have been sent, or the window check did not run.
    if not src_inside or not src_outside:
        errors.append(f"source reset: {src_inside} events within the window and {src_outside} "
                      f"after it; both must be sent")
    for e in errors[:20]:
        dut._log.error(e)
    assert not errors, f"{len(errors)} errors, first: {errors[0]}"
