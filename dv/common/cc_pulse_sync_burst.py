"""hce_pulse_sync: close events merge, none is lost.

Rules checked (common-cell interface): events that arrive while a transfer is under way are
merged into one pending event that is sent next. Each burst is 1 to 8 source events, either
in consecutive source cycles or with a random gap before each event after the first (none,
1 to 3 source cycles, or a random time up to a whole transfer, so that events land in every
phase of the handshake, including while an event is already pending). After each burst the
test waits until neither an event nor a destination pulse has been seen for a whole transfer
plus the latency bound (8 destination plus 8 source cycles, plus 4 destination cycles, at the
longest jittered periods); then, counting each destination cycle with dst_pulse_o high as one
pulse:
- the burst gave at least 1 and at most N destination pulses (N its number of events);
- at least one of them was shown on the second or a later destination edge after the source
  edge that took the burst's last event (the last event is never lost: it is sent by the
  transfer it starts or by the pending transfer that follows the one under way);
- no event is lost overall: the pulses counted since reset are at least one per burst and at
  most one per event;
- the pulses stop: the cell is quiet within three transfers after the burst's last event.
Clock ratios as in the spaced-event test.
"""

import cocotb
from cocotb.triggers import Timer

from cc_pulse import (LATENCY_MIN, now, quiet, quiet_ps, ratios, send, set_ratio,
                      src_cycles, start, transfer_ps)
from cc_util import rng_for


async def burst(dut, rng, n, xfer, sp):
    """Send one burst of n events; return the taking edge times."""
    if rng.random() < 0.4:
        return await send(dut, n)
    taken = await send(dut)
    for _ in range(n - 1):
        kind = rng.randrange(3)
        if kind == 1:
            await src_cycles(dut, rng.randint(1, 3))
        elif kind == 2:
            await Timer(rng.randint(0, xfer), unit="ps")
        taken += await send(dut)
    return taken


@cocotb.test(timeout_time=50, timeout_unit="ms")
async def pulse_sync_bursts(dut):
    rng = rng_for(dut, salt=1)
    sclk, dclk, mon = await start(dut, rng)
    errors = mon.errors
    bursts = events = 0
    base = len(mon.pulses)
    for sp, dp, jit in ratios(rng):
        set_ratio(sclk, dclk, sp, dp, jit)
        xfer = transfer_ps(sp, dp, jit)
        await Timer(xfer, unit="ps")
        for _ in range(25):
            await Timer(rng.randint(0, sp + dp), unit="ps")
            n = rng.choice([1, 2, 2, 3, 3, 4, 5, 6, 8])
            before = len(mon.pulses)
            taken = await burst(dut, rng, n, xfer, sp)
            bursts += 1
            events += n
            where = (f"src {sp} dst {dp} ps: burst of {n} events from {taken[0]} to "
                     f"{taken[-1]} ps")
            if not await quiet(mon, taken[-1], quiet_ps(sp, dp, jit), 3 * xfer):
                errors.append(f"{where}: destination pulses still coming at {now()} ps")
            got = len(mon.pulses) - before
            if not 1 <= got <= n:
                errors.append(f"{where} gave {got} destination pulses (expected 1 to {n})")
            if mon.count_since(taken[-1], LATENCY_MIN) < 1:
                errors.append(f"{where}: no destination pulse after the last event")
            total = len(mon.pulses) - base
            if not bursts <= total <= events:
                errors.append(f"{where}: {total} destination pulses for {bursts} bursts of "
                              f"{events} events since reset (an event lost or invented)")
    dut._log.info(f"{bursts} bursts of {events} events checked, "
                  f"{len(mon.pulses) - base} destination pulses")
    for e in errors[:20]:
        dut._log.error(e)
    assert not errors, f"{len(errors)} errors, first: {errors[0]}"
