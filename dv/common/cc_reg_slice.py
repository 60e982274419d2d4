"""hce_reg_slice: order, no loss, throughput and registered outputs under random backpressure.

Rules checked (common-cell interface): every word taken on the input leaves once, in order;
out_valid_o holds until out_ready_i and out_data_o is stable meanwhile; a word taken into an
empty slice is on the output the next cycle (one cycle latency); with the input always valid
and the output always ready one word passes per cycle; the input is never refused while the
slice is empty; in_ready_o does not follow out_ready_i within a cycle, and out_valid_o and
out_data_o do not follow the input within a cycle (all registered).
"""

import cocotb
from cocotb.triggers import FallingEdge, ReadOnly, RisingEdge, Timer

from cc_util import param, rng_for, reset, start_clock


@cocotb.test(timeout_time=100, timeout_unit="ms")
async def reg_slice_random(dut):
    width = param(dut, "Width")
    rng = rng_for(dut)
    await start_clock(dut.clk_i, dut.rst_ni)
    dut.in_valid_i.value = 0
    dut.in_data_i.value = 0
    dut.out_ready_i.value = 0
    await reset(dut, dut.clk_i, dut.rst_ni)
    sent = []
    got = []
    errors = []
    offered = None
    held = None           # output word seen valid and not yet taken
    in_fire = out_fire = False
    phases = [(400, 0.5, 0.5), (300, 1.0, 1.0), (300, 1.0, 0.3), (300, 0.3, 1.0),
              (400, 0.8, 0.8), (200, 0.0, 1.0)]
    for cycles, p_in, p_out in phases:
        outs = 0
        for cyc in range(cycles):
            await FallingEdge(dut.clk_i)
            if in_fire:
                sent.append(offered)
                offered = None
            if out_fire:
                held = None
            in_ready_before = int(dut.in_ready_o.value)
            out_valid_before = int(dut.out_valid_o.value)
            out_data_before = dut.out_data_o.value
            # Registered outputs: toggling the far side inside the cycle changes nothing.
            dut.out_ready_i.value = 1 - int(dut.out_ready_i.value)
            if offered is None:
                dut.in_valid_i.value = 1
                dut.in_data_i.value = rng.getrandbits(width)
            await Timer(1, unit="ns")
            if int(dut.in_ready_o.value) != in_ready_before:
                errors.append("in_ready_o follows out_ready_i within a cycle")
            if int(dut.out_valid_o.value) != out_valid_before or \
                    dut.out_data_o.value != out_data_before:
                errors.append("out_valid_o or out_data_o follows the input within a cycle")
            if offered is None and rng.random() < p_in:
                offered = rng.getrandbits(width)
            dut.in_valid_i.value = int(offered is not None)
            dut.in_data_i.value = offered if offered is not None else 0
            ready = rng.random() < p_out
            dut.out_ready_i.value = int(ready)
            await ReadOnly()
            valid = int(dut.out_valid_o.value)
            in_ready = int(dut.in_ready_o.value)
            if valid:
                data = int(dut.out_data_o.value)
                if held is not None and data != held:
                    errors.append(f"out_data_o changed from {held:#x} to {data:#x} while stalled")
                held = data
            elif held is not None:
                errors.append("out_valid_o dropped before out_ready_i")
            if not valid and not in_ready and len(sent) == len(got):
                errors.append("input refused while the slice is empty")
            in_fire = offered is not None and in_ready == 1
            out_fire = valid == 1 and ready
            if out_fire:
                got.append(held)
                outs += 1
                exp = sent[len(got) - 1] if len(got) <= len(sent) else None
                if exp != held:
                    errors.append(f"word {len(got) - 1}: {held:#x} out, {exp} in")
            # Latency: a word taken into an empty slice is valid right after that edge.
            if in_fire and not valid and len(sent) == len(got):
                await RisingEdge(dut.clk_i)
                await ReadOnly()
                if int(dut.out_valid_o.value) != 1:
                    errors.append("word taken into an empty slice not out the next cycle")
        if p_in == 1.0 and p_out == 1.0:
            if outs < cycles - 2:
                errors.append(f"{outs} words in {cycles} cycles with no backpressure")
        dut._log.info(f"phase {p_in}/{p_out}: {outs} words out")
    await FallingEdge(dut.clk_i)
    if in_fire:
        sent.append(offered)
    if len(got) != len(sent):
        errors.append(f"{len(sent)} words in, {len(got)} out after draining")
    for e in errors[:20]:
        dut._log.error(e)
    assert not errors, f"{len(errors)} errors, first: {errors[0]}"
