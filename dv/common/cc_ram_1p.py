"""hce_ram_1p: read latency, read-after-write and read-data hold, against an array model.

Rules checked (common-cell interface): rdata_o holds the addressed word from the cycle after a
read (req_i with we_i low) on; it holds that word until the next read, through idle cycles and
writes (a write never changes rdata_o); a read returns the word of the last write to that
address, including a write in the cycle just before the read; req_i low does nothing. Only
written addresses are read (contents are undefined until written).
"""

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, ReadOnly, RisingEdge, Timer

from cc_util import param, rng_for


@cocotb.test(timeout_time=20, timeout_unit="ms")
async def ram_1p_random(dut):
    depth = param(dut, "Depth")
    width = param(dut, "Width")
    rng = rng_for(dut)
    dut.req_i.value = 0
    dut.we_i.value = 0
    dut.addr_i.value = 0
    dut.wdata_i.value = 0
    await Timer(1, unit="ns")
    cocotb.start_soon(Clock(dut.clk_i, 10, unit="ns").start(start_high=False))
    mem = {}
    last_read = None       # word expected on rdata_o (None before the first read)
    errors = []
    stats = {"read": 0, "write": 0, "idle": 0, "raw": 0}
    prev_write = None
    # Phases: (cycles, p_req, p_write)
    for cycles, p_req, p_wr in [(depth + 8, 1.0, 1.0), (6 * depth + 200, 0.8, 0.4),
                                (300, 0.3, 0.5), (300, 1.0, 0.5)]:
        for _ in range(cycles):
            await FallingEdge(dut.clk_i)
            req = rng.random() < p_req
            we = req and (rng.random() < p_wr or not mem)
            addr = rng.randrange(depth)
            if req and not we:
                # Read a written address; half the time the one written just before.
                if prev_write is not None and rng.random() < 0.5:
                    addr = prev_write
                else:
                    addr = rng.choice(list(mem))
            data = rng.getrandbits(width)
            dut.req_i.value = int(req)
            dut.we_i.value = int(we)
            dut.addr_i.value = addr if req else rng.randrange(depth)
            dut.wdata_i.value = data
            await RisingEdge(dut.clk_i)
            # Model: the access of the edge just passed.
            if req and we:
                mem[addr] = data
                stats["write"] += 1
                prev_write = addr
            elif req:
                stats["raw"] += int(addr == prev_write)
                last_read = mem[addr]
                stats["read"] += 1
                prev_write = None
            else:
                stats["idle"] += 1
                prev_write = None
            await ReadOnly()
            if last_read is not None:
                got = dut.rdata_o.value
                if not got.is_resolvable or int(got) != last_read:
                    errors.append(f"rdata_o {got} after the edge, expected {last_read:#x} "
                                  f"(last access: req {int(req)} we {int(we)} addr {addr})")
    dut._log.info(f"accesses: {stats}")
    assert stats["raw"] > 10, "too few reads right after a write of the same address"
    for e in errors[:20]:
        dut._log.error(e)
    assert not errors, f"{len(errors)} errors, first: {errors[0]}"
