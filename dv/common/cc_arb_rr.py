"""hce_arb_rr: grants against a round-robin model over random request patterns.

Rules checked (common-cell interface): gnt_o is one-hot or zero, a subset of req_i, non-zero
exactly when some requester requests, combinational from req_i and the pointer; gnt_idx_o
names the granted requester and gnt_valid_o says whether there is one; the granted requester
is the first requester at or after the priority pointer (in index order, wrapping); ack_i
moves the pointer just past the granted requester and nothing else moves it. The pointer
after reset is not specified: the model starts with every pointer value possible and keeps
those consistent with the grants seen. Fairness: a requester that keeps requesting is
granted within N acks.
"""

import cocotb
from cocotb.triggers import FallingEdge, RisingEdge, Timer

from cc_util import param, rng_for, reset, start_clock


def rr_pick(req, ptr, n):
    for k in range(n):
        i = (ptr + k) % n
        if (req >> i) & 1:
            return i
    return None


@cocotb.test(timeout_time=100, timeout_unit="ms")
async def arb_rr_random(dut):
    n = param(dut, "N")
    rng = rng_for(dut)
    await start_clock(dut.clk_i, dut.rst_ni)
    dut.req_i.value = 0
    dut.ack_i.value = 0
    await reset(dut, dut.clk_i, dut.rst_ni)
    ptrs = set(range(n))          # pointer values consistent with what was seen
    waiting = [0] * n             # acks since requester i began waiting, while it requests
    errors = []
    grants = [0] * n
    phases = [(400, 0.5, 0.7), (300, 1.0, 1.0), (300, 0.2, 0.5), (300, 0.9, 0.3),
              (300, 0.7, 1.0)]
    persistent = 0
    for cycles, p_req, p_ack in phases:
        for cyc in range(cycles):
            await FallingEdge(dut.clk_i)
            # Persistent requesters keep requesting across cycles; others change at random.
            if cyc % 50 == 0:
                persistent = rng.getrandbits(n) if p_req < 1.0 else (1 << n) - 1
            req = persistent | sum(int(rng.random() < p_req) << i for i in range(n))
            dut.req_i.value = req
            await Timer(1, unit="ns")
            gnt = int(dut.gnt_o.value)
            gv = int(dut.gnt_valid_o.value)
            gi = int(dut.gnt_idx_o.value)
            if gnt & (gnt - 1):
                errors.append(f"gnt_o {gnt:#x} not one-hot for req {req:#x}")
            if gnt & ~req:
                errors.append(f"gnt_o {gnt:#x} not a subset of req {req:#x}")
            if gv != int(req != 0) or gv != int(gnt != 0):
                errors.append(f"gnt_valid_o {gv} with req {req:#x} gnt {gnt:#x}")
            if gnt and gnt != (1 << gi):
                errors.append(f"gnt_idx_o {gi} for gnt_o {gnt:#x}")
            if gnt:
                g = gnt.bit_length() - 1
                consistent = {p for p in ptrs if rr_pick(req, p, n) == g}
                if not consistent:
                    errors.append(f"req {req:#x} granted {g}; round robin from pointer "
                                  f"{sorted(ptrs)} grants {rr_pick(req, min(ptrs), n)}")
                    consistent = {g}
                ptrs = consistent
            ack = gv == 1 and rng.random() < p_ack
            dut.ack_i.value = int(ack)
            if ack:
                g = gnt.bit_length() - 1
                grants[g] += 1
                ptrs = {(g + 1) % n}
                for i in range(n):
                    if i == g:
                        waiting[i] = 0
                    elif (persistent >> i) & 1:
                        waiting[i] += 1
                        if waiting[i] >= n:
                            errors.append(f"requester {i} waited {waiting[i]} acks")
                    else:
                        waiting[i] = 0
            if cyc % 50 == 49:
                waiting = [0] * n
        dut._log.info(f"grants so far {grants}")
    await RisingEdge(dut.clk_i)
    dut.ack_i.value = 0
    for e in errors[:20]:
        dut._log.error(e)
    assert not errors, f"{len(errors)} errors, first: {errors[0]}"
