"""hce_ram_2p: read latency, same-cycle collision, read-data hold, against an array model.

Rules checked (common-cell interface): rd_data_o holds the word at rd_addr_i from the cycle
after rd_en_i on, and holds it until the next read (through cycles without rd_en_i, writes
included); a write and a read of one address in the same cycle return the old word, and a read
in the next cycle returns the new one; a write and a read of different addresses in one cycle
both take effect. Only written addresses are read (contents are undefined until written).
"""

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, ReadOnly, RisingEdge, Timer

from cc_util import param, rng_for


@cocotb.test(timeout_time=20, timeout_unit="ms")
async def ram_2p_random(dut):
    depth = param(dut, "Depth")
    width = param(dut, "Width")
    rng = rng_for(dut)
    for sig in (dut.wr_en_i, dut.wr_addr_i, dut.wr_data_i, dut.rd_en_i, dut.rd_addr_i):
        sig.value = 0
    await Timer(1, unit="ns")
    cocotb.start_soon(Clock(dut.clk_i, 10, unit="ns").start(start_high=False))
    mem = {}
    last_read = None
    errors = []
    stats = {"read": 0, "write": 0, "collision": 0, "after_write": 0, "both": 0}
    prev_write = None
    for cycles, p_wr, p_rd in [(depth + 8, 1.0, 0.0), (6 * depth + 200, 0.6, 0.7),
                               (300, 0.2, 0.3), (300, 1.0, 1.0)]:
        for _ in range(cycles):
            await FallingEdge(dut.clk_i)
            wr = rng.random() < p_wr or not mem
            rd = bool(mem) and rng.random() < p_rd
            wa = rng.randrange(depth)
            wd = rng.getrandbits(width)
            ra = rng.choice(list(mem)) if mem else 0
            if rd:
                r = rng.random()
                if wr and r < 0.3 and wa in mem:
                    ra = wa                      # collision: old word expected
                elif prev_write is not None and r < 0.6:
                    ra = prev_write              # read right after the write
            dut.wr_en_i.value = int(wr)
            dut.wr_addr_i.value = wa
            dut.wr_data_i.value = wd
            dut.rd_en_i.value = int(rd)
            dut.rd_addr_i.value = ra
            await RisingEdge(dut.clk_i)
            if rd:
                last_read = mem[ra]             # the word before this edge's write
                stats["read"] += 1
                stats["collision"] += int(wr and ra == wa)
                stats["after_write"] += int(ra == prev_write)
                stats["both"] += int(wr and ra != wa)
            if wr:
                mem[wa] = wd
                stats["write"] += 1
            prev_write = wa if wr else None
            await ReadOnly()
            if last_read is not None:
                got = dut.rd_data_o.value
                if not got.is_resolvable or int(got) != last_read:
                    errors.append(f"rd_data_o {got} after the edge, expected {last_read:#x} "
                                  f"(wr {int(wr)}@{wa} rd {int(rd)}@{ra})")
    dut._log.info(f"accesses: {stats}")
    assert stats["collision"] > 10 and stats["after_write"] > 10 and stats["both"] > 10
    for e in errors[:20]:
        dut._log.error(e)
    assert not errors, f"{len(errors)} errors, first: {errors[0]}"
