"""hce_fifo_async: a fixed interleaving of both clocks with resets of each side alone.

The schedule below gives, in steps of 10 ns, each clock's level, each reset, when a word is
offered (it stays offered until taken or a write reset) and the read ready input. The clocks
have irregular gaps (the read clock often several times slower than the write clock). A read
reset comes while the read side acknowledges the first clear (step 7); a write reset starts
on a read clock edge during the write side's clear (step 14); after 3 words are written, a
write reset starts on a read clock edge while the read side acknowledges a clear (step 34).
Inputs change 1 ns after the clock edges of a step, so each edge samples the inputs of the
step before it.

Rules checked (common-cell interface): every word read was written, in write order, at most
once (words in the FIFO when a reset starts may be dropped, and a few written just before a
write reset may still be read); after the schedule both clocks run freely (write 10 ns, read
23 ns), the FIFO must be ready again within 200 write cycles, and then 40 words written with
random gaps, with the read side always ready, are all read in order, with nothing else.
"""

import os

import cocotb
from cocotb.triggers import FallingEdge, ReadOnly, RisingEdge, Timer

from cc_util import JitterClock, param, rng_for

STEP_NS = 10
# One character per step: clock level, reset (1: released), wr_valid_i, rd_ready_i.
WR_CLK = "011010010001010010010101010101010100101010101001010101011"
RD_CLK = "001010100100001000101000000010000010000001000010100000000"
WR_RST = "011111111111110111111111111111111101111111111111111111111"
RD_RST = "011111101111111111111111111111111111111111111111111111111"
WR_VALID = "000000000000000000000000000010101000000000000010000000000"
RD_READY = "000000000000000000000000000000000000000000000001000000000"
NEW_WORDS = 40
NEW_BASE = 1000        # tags of the words written after the schedule


@cocotb.test(timeout_time=50, timeout_unit="ms")
async def fifo_async_fixed_edges(dut):
    width = param(dut, "Width")
    assert width >= 12, "the test tags words with a 12-bit or wider sequence number"
    rng = rng_for(dut, salt=2)
    seed = int(os.environ.get("RANDOM_SEED", getattr(cocotb, "RANDOM_SEED", 1)))
    dut._log.info(f"random seed {seed} (cc_util.rng_for, salt 2: gaps after the schedule)")
    errors = []

    def fail(msg):
        errors.append(msg)
        dut._log.error(msg)

    written = 0          # words taken by the write side so far (tag = index)
    last_read = -1

    def check_read(tag):
        nonlocal last_read
        if tag >= written and tag < NEW_BASE:
            fail(f"read word {tag} that was never written ({written} written)")
        elif tag <= last_read:
            fail(f"read word {tag} after word {last_read}: out of order or twice")
        last_read = tag

    # Replay: at each step the clocks move first, then the other inputs 1 ns later.
    prev = None
    offered = False      # a word offered and not yet taken stays offered (valid/ready rule)
    for k in range(len(WR_CLK)):
        wr_clk, rd_clk = int(WR_CLK[k]), int(RD_CLK[k])
        if prev is not None:
            if wr_clk and not prev["wr_clk"] and prev["wr_push"]:
                written += 1
                offered = False
            if rd_clk and not prev["rd_clk"] and prev["rd_pop"]:
                check_read(prev["rd_data"])
        dut.wr_clk_i.value = wr_clk
        dut.rd_clk_i.value = rd_clk
        await Timer(1, unit="ns")
        dut.wr_rst_ni.value = int(WR_RST[k])
        dut.rd_rst_ni.value = int(RD_RST[k])
        offered = (offered or WR_VALID[k] == "1") and WR_RST[k] == "1"
        dut.wr_valid_i.value = int(offered)
        dut.wr_data_i.value = written
        dut.rd_ready_i.value = int(RD_READY[k])
        await Timer(STEP_NS - 2, unit="ns")
        wr_push = offered and int(dut.wr_ready_o.value)
        rd_pop = int(RD_READY[k]) and int(RD_RST[k]) and int(dut.rd_valid_o.value)
        prev = {"wr_clk": wr_clk, "rd_clk": rd_clk, "wr_push": wr_push, "rd_pop": rd_pop,
                "rd_data": int(dut.rd_data_o.value) if rd_pop else None}
        await Timer(1, unit="ns")
    dut.wr_valid_i.value = 0
    dut.rd_ready_i.value = 1
    dut.wr_rst_ni.value = 1
    dut.rd_rst_ni.value = 1

    # Free-running clocks: words left from the schedule may be read (checked as above), then
    # the FIFO must be ready again and deliver the new words exactly.
    JitterClock(dut.wr_clk_i, 10000, 0, rng).start()
    JitterClock(dut.rd_clk_i, 23000, 0, rng).start()

    new_read = []

    def record(data):
        if data >= NEW_BASE:
            new_read.append(data)
        else:
            check_read(data)

    async def read_loop():
        # rd_ready_i is held high: a word shown before a rising read edge is taken on it.
        pending = int(dut.rd_data_o.value) if int(dut.rd_valid_o.value) else None
        while True:
            await RisingEdge(dut.rd_clk_i)
            if pending is not None:
                record(pending)
            await ReadOnly()
            pending = int(dut.rd_data_o.value) if int(dut.rd_valid_o.value) else None

    cocotb.start_soon(read_loop())
    ready_seen = False
    for _ in range(200):
        await FallingEdge(dut.wr_clk_i)
        await ReadOnly()
        if int(dut.wr_ready_o.value):
            ready_seen = True
            break
    if not ready_seen:
        fail("FIFO not ready again 200 write cycles after the schedule")
    tag = NEW_BASE
    valid = False
    while ready_seen and tag < NEW_BASE + NEW_WORDS:
        await FallingEdge(dut.wr_clk_i)
        valid = valid or rng.random() < 0.5
        dut.wr_valid_i.value = int(valid)
        dut.wr_data_i.value = tag
        await ReadOnly()
        if valid and int(dut.wr_ready_o.value):
            tag += 1
            valid = False
    await FallingEdge(dut.wr_clk_i)
    dut.wr_valid_i.value = 0
    await Timer(100 * 23, unit="ns")
    expect = list(range(NEW_BASE, NEW_BASE + NEW_WORDS))
    if ready_seen and new_read != expect:
        fail(f"after the schedule read {new_read[:8]}... ({len(new_read)} words), expected "
             f"{NEW_BASE}..{NEW_BASE + NEW_WORDS - 1} in order")
    dut._log.info(f"schedule: {written} written, last read {last_read}; after it "
                  f"{len(new_read)} of {NEW_WORDS} new words read")
    assert not errors, f"{len(errors)} errors, first: {errors[0]}"
