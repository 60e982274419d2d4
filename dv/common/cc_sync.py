"""hce_sync_2ff and hce_rst_sync: reset values and edge timing.

Rules checked (common-cell interface): hce_sync_2ff holds ResetValue while in reset (reset
asserted asynchronously, between clock edges, takes effect at once) and shows d_i two clk_i
edges after d_i changes (d_i sampled at edge k is on q_o after edge k + 1, never earlier),
for d_i changed at random points between edges. hce_rst_sync asserts rst_no at once when
rst_ni falls (no clock edge needed) and releases it synchronously: low after the first rising
edge that follows the release of rst_ni, high after the second.
"""

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, ReadOnly, RisingEdge, Timer

from cc_util import param, rng_for

PERIOD_PS = 10000


@cocotb.test(timeout_time=100, timeout_unit="ms")
async def sync_timing(dut):
    rng = rng_for(dut)
    width = param(dut, "Width")
    reset_value = param(dut, "ResetValue")
    errors = []
    dut.rst_ni.value = 0
    dut.sync_rst_ni.value = 0
    dut.d_i.value = 0
    await Timer(1000, unit="ps")
    cocotb.start_soon(Clock(dut.clk_i, PERIOD_PS, unit="ps").start(start_high=False))
    # hce_sync_2ff
    await Timer(3 * PERIOD_PS, unit="ps")
    dut.sync_rst_ni.value = 1
    await Timer(3 * PERIOD_PS + 2000, unit="ps")
    if int(dut.q_o.value) != reset_value:
        errors.append(f"q_o {int(dut.q_o.value):#x} in reset, ResetValue {reset_value:#x}")
    await FallingEdge(dut.clk_i)
    dut.rst_ni.value = 1
    sampled = []            # d_i at each rising edge
    d = 0
    for cyc in range(400):
        # Change d_i at a random point of the cycle, away from the rising edge itself.
        await RisingEdge(dut.clk_i)
        await ReadOnly()
        sampled.append(d)
        q = int(dut.q_o.value)
        # After edge k (index len-1), q_o holds d_i sampled at edge k - 1.
        exp = sampled[-2] if len(sampled) >= 2 else reset_value
        if q != exp:
            errors.append(f"edge {cyc}: q_o {q:#x}, expected {exp:#x} (d_i one edge earlier)")
        await Timer(rng.randint(500, PERIOD_PS - 500), unit="ps")
        if rng.random() < 0.5:
            d = rng.getrandbits(width)
            dut.d_i.value = d
    # Asynchronous reset between edges.
    await FallingEdge(dut.clk_i)
    await Timer(1000, unit="ps")
    dut.rst_ni.value = 0
    await Timer(500, unit="ps")
    if int(dut.q_o.value) != reset_value:
        errors.append("q_o not at ResetValue right after an asynchronous reset")
    dut.rst_ni.value = 1

    # hce_rst_sync
    for trial in range(20):
        await Timer(rng.randint(500, PERIOD_PS - 500), unit="ps")
        dut.sync_rst_ni.value = 0
        await Timer(200, unit="ps")
        if int(dut.rst_no.value) != 0:
            errors.append(f"trial {trial}: rst_no not low at once after rst_ni fell")
        for _ in range(rng.randint(1, 3)):
            await RisingEdge(dut.clk_i)
        await Timer(rng.randint(500, PERIOD_PS - 500), unit="ps")
        dut.sync_rst_ni.value = 1
        await RisingEdge(dut.clk_i)
        await ReadOnly()
        if int(dut.rst_no.value) != 0:
            errors.append(f"trial {trial}: rst_no high after one edge")
        await RisingEdge(dut.clk_i)
        await ReadOnly()
        if int(dut.rst_no.value) != 1:
            errors.append(f"trial {trial}: rst_no not high after two edges")
        for _ in range(rng.randint(1, 4)):
            await RisingEdge(dut.clk_i)
        await ReadOnly()
        if int(dut.rst_no.value) != 1:
            errors.append(f"trial {trial}: rst_no dropped without rst_ni")
    for e in errors[:20]:
        dut._log.error(e)
    assert not errors, f"{len(errors)} errors, first: {errors[0]}"
