"""hce_credit_cnt: count and avail against a model over random legal take and give.

Rules checked (common-cell interface): the count starts at MaxCredits after reset (also after
a reset in the middle of a run); take lowers it by one, give raises it by one, both in one
cycle leave it unchanged; avail_o is high exactly when the count is not zero. The stimulus
never takes without a credit nor gives past MaxCredits (those are assertion failures of the
bound checker).
"""

import cocotb
from cocotb.triggers import FallingEdge, ReadOnly, RisingEdge

from cc_util import param, rng_for, reset, start_clock


@cocotb.test(timeout_time=100, timeout_unit="ms")
async def credit_cnt_random(dut):
    maxc = param(dut, "MaxCredits")
    rng = rng_for(dut)
    await start_clock(dut.clk_i, dut.rst_ni)
    dut.take_i.value = 0
    dut.give_i.value = 0
    errors = []
    for run in range(3):
        await reset(dut, dut.clk_i, dut.rst_ni)
        count = maxc
        for cyc in range(800):
            await FallingEdge(dut.clk_i)
            p_take = [0.5, 0.9, 0.1, 0.5][(cyc // 200) % 4]
            take = count > 0 and rng.random() < p_take
            give = (count - int(take)) < maxc and count < maxc and rng.random() < 1 - p_take
            dut.take_i.value = int(take)
            dut.give_i.value = int(give)
            await ReadOnly()
            got = int(dut.count_o.value)
            avail = int(dut.avail_o.value)
            if got != count:
                errors.append(f"run {run} cycle {cyc}: count_o {got} != {count}")
            if avail != int(count != 0):
                errors.append(f"run {run} cycle {cyc}: avail_o {avail} with count {count}")
            count += int(give) - int(take)
        await FallingEdge(dut.clk_i)
        dut.take_i.value = 0
        dut.give_i.value = 0
    await RisingEdge(dut.clk_i)
    for e in errors[:20]:
        dut._log.error(e)
    assert not errors, f"{len(errors)} errors, first: {errors[0]}"
