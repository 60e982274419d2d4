"""hce_fifo_async: resets of one side close together, with a read clock much slower.

Rules checked (common-cell interface, the same Tracker as the ratio test): words are read in
write order, at most once; no word written before a reset is read once the FIFO is ready
again; every word written after the FIFO is ready again is read; wr_ready_o and rd_valid_o
stay low during a reset. The read clock is 4 to 12 times slower than the write clock. Each
of 150 rounds runs random traffic, then one of:
- a read reset, then, 0 to 4 read periods later (drawn at random, to the picosecond), a
  short write reset: it lands while the read side may still answer the clear of its own
  reset, and on any phase of the read clock;
- 2 to 4 write resets of one write cycle, 2 write periods to 2 read periods apart: each
  may come while the read side still acknowledges the clear of the one before;
- a read reset and a write reset in the same read period;
- a write reset, a read reset 1 to 4 read periods later (while the read side may be
  acknowledging the first clear), and a write reset 1 to 6 read periods after that.
Each round ends with 15 read periods of traffic, a drain (no writes, the read side always
ready, Depth + 20 read periods) and a check that every word written in the round after the
FIFO was ready again was read. The write and read sides are always willing in half
the rounds (the FIFO holds words when the reset comes) and random in the others.
"""

import os

import cocotb
from cocotb.triggers import Timer

from cc_fifo_async import Tracker, mark_release, reader, writer, SYNC_MARGIN_CYCLES
from cc_util import JitterClock, param, rng_for

ROUNDS = 150


@cocotb.test(timeout_time=200, timeout_unit="ms")
async def fifo_async_close_resets_slow_read(dut):
    width = param(dut, "Width")
    capacity = param(dut, "Depth") + param(dut, "OutReg", 0)
    rng = rng_for(dut, salt=1)
    seed = int(os.environ.get("RANDOM_SEED", getattr(cocotb, "RANDOM_SEED", 1)))
    dut._log.info(f"random seed {seed} (cc_util.rng_for, salt 1)")
    tr = Tracker(dut._log)
    ctl = {"stop": False, "p_wr": 0.0, "p_rd": 0.0, "wr_reset": 0, "rd_reset": 0, "tokens": 0,
           "mask": (1 << min(width, 24)) - 1, "push_count": 0, "pop_count": 0, "margin": 0}
    assert width >= 12, "the test tags words with a 12-bit or wider sequence number"
    wr_period = rng.randint(3000, 6000)
    rd_period = wr_period * rng.randint(4, 12) + rng.randint(0, 999)
    dut._log.info(f"write period {wr_period} ps, read period {rd_period} ps")
    ctl["margin"] = SYNC_MARGIN_CYCLES * rd_period
    wclk = JitterClock(dut.wr_clk_i, wr_period, 0, rng)
    rclk = JitterClock(dut.rd_clk_i, rd_period, 0, rng)
    dut.wr_rst_ni.value = 0
    dut.rd_rst_ni.value = 0
    dut.wr_valid_i.value = 0
    dut.wr_data_i.value = 0
    dut.rd_ready_i.value = 0
    await Timer(1, unit="ns")
    wclk.start()
    rclk.start()
    await Timer(5 * rd_period, unit="ps")
    dut.wr_rst_ni.value = 1
    dut.rd_rst_ni.value = 1
    await Timer(10 * rd_period, unit="ps")
    cocotb.start_soon(writer(dut, tr, ctl, rng))
    cocotb.start_soon(reader(dut, tr, ctl, rng))
    cocotb.start_soon(mark_release(tr))

    kinds = {"read then write": 0, "write train": 0, "both": 0, "write read write": 0}
    for _ in range(ROUNDS):
        if rng.random() < 0.5:
            ctl["p_wr"], ctl["p_rd"] = 1.0, 1.0
        else:
            ctl["p_wr"], ctl["p_rd"] = rng.choice([0.3, 0.7]), rng.choice([0.3, 0.7])
        await Timer(rng.randint(5, 10) * rd_period, unit="ps")
        kind = rng.choice(list(kinds))
        kinds[kind] += 1
        if kind == "read then write":
            ctl["rd_reset"] = 1
            await Timer(rng.randint(0, 4 * rd_period), unit="ps")
            ctl["wr_reset"] = rng.randint(1, 2)
        elif kind == "write train":
            for _ in range(rng.randint(2, 4)):
                ctl["wr_reset"] = 1
                await Timer(rng.randint(2 * wr_period, 2 * rd_period), unit="ps")
        elif kind == "both":
            ctl["rd_reset"] = 1
            await Timer(rng.randint(0, rd_period), unit="ps")
            ctl["wr_reset"] = rng.randint(1, 2)
        else:
            ctl["wr_reset"] = 1
            await Timer(rng.randint(rd_period, 4 * rd_period), unit="ps")
            ctl["rd_reset"] = 1
            await Timer(rng.randint(rd_period, 6 * rd_period), unit="ps")
            ctl["wr_reset"] = 1
        start = len(tr.pushed)
        await Timer(15 * rd_period, unit="ps")
        ctl["p_wr"], ctl["p_rd"] = 0.0, 1.0
        await Timer((capacity + 20) * rd_period, unit="ps")
        # The FIFO is ready again after the round's last reset, and every word written since
        # was read in the drain.
        last = tr.resets[-1]
        if "ready" not in last:
            tr.fail(f"not ready again 15 read periods after the {kind} resets")
        else:
            unread = [w for w in range(start, len(tr.pushed))
                      if tr.pushed[w] >= last["ready"] and w not in tr.popped]
            if unread:
                tr.fail(f"{len(unread)} words written after ready-again not read (first "
                        f"{unread[0]})")
        if tr.errors:
            break

    ctl["p_wr"], ctl["p_rd"] = 0.0, 1.0
    await Timer(60 * rd_period, unit="ps")
    ctl["stop"] = True
    await Timer(2 * rd_period, unit="ps")
    dut._log.info(f"{len(tr.pushed)} written, {tr.pop_count} read, {len(tr.resets)} resets, "
                  f"rounds {kinds}")
    assert not tr.errors, f"{len(tr.errors)} errors, first: {tr.errors[0]}"
    assert tr.pop_count > 200, "too little traffic to judge"
