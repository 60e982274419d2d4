"""hce_arb_wrr: weighted round-robin grants against a model over random request patterns.

Rules checked (common-cell interface): everything hce_arb_rr promises (one-hot or zero grant,
a subset of the requests, gnt_idx_o and gnt_valid_o consistent); the granted requester keeps
the grant for up to weight_i acks (0 counts as 1) while it requests, then priority moves past
it in round-robin order. Model: a holder and its ack count; an ack of the holder counts one,
an ack of another requester makes it the holder with a count of one; when the count reaches
the holder's weight the pointer moves just past it. The pointer after reset is not specified:
the model starts with every pointer value possible. Weight counts: with every requester
requesting, the grants come in runs of exactly weight acks, in index order. Weights change only
while the arbiter is held in reset.
"""

import cocotb
from cocotb.triggers import FallingEdge, RisingEdge, Timer

from cc_util import param, rng_for, reset, start_clock


def pick(req, ptr, n):
    for k in range(n):
        i = (ptr + k) % n
        if (req >> i) & 1:
            return i
    return None


def step(state, g, weights, n):
    """Model state (ptr, holder, count) after an ack of requester g."""
    ptr, holder, count = state
    count = count + 1 if holder == g else 1
    if count >= max(weights[g], 1):
        return ((g + 1) % n, None, 0)
    return (g, g, count)


@cocotb.test(timeout_time=100, timeout_unit="ms")
async def arb_wrr_random(dut):
    n = param(dut, "N")
    ww = param(dut, "WeightW", 8)
    rng = rng_for(dut)
    await start_clock(dut.clk_i, dut.rst_ni)
    dut.req_i.value = 0
    dut.ack_i.value = 0
    dut.weight_i.value = 0
    errors = []
    wmax = min((1 << ww) - 1, 6)
    weight_sets = [[0] * n, [1] * n, [rng.randint(0, wmax) for _ in range(n)],
                   [rng.randint(0, wmax) for _ in range(n)], [(1 << ww) - 1 if i == 0 else 2
                                                              for i in range(n)]]
    for weights in weight_sets:
        dut.weight_i.value = sum(w << (ww * i) for i, w in enumerate(weights))
        await reset(dut, dut.clk_i, dut.rst_ni)
        states = {(p, None, 0) for p in range(n)}
        runs = []           # (requester, consecutive acks) in the all-requesting phase
        long_phase = weights[0] > 8
        for phase, (cycles, p_req, p_ack) in enumerate([(600, 1.0, 1.0), (600, 0.5, 0.7),
                                                        (400, 0.8, 1.0), (400, 0.3, 0.5)]):
            if long_phase and phase == 0:
                cycles = 3 * (weights[0] + 2 * (n - 1))
            for _ in range(cycles):
                await FallingEdge(dut.clk_i)
                req = sum(int(rng.random() < p_req) << i for i in range(n))
                dut.req_i.value = req
                await Timer(1, unit="ns")
                gnt = int(dut.gnt_o.value)
                gv = int(dut.gnt_valid_o.value)
                gi = int(dut.gnt_idx_o.value)
                if gnt & (gnt - 1) or gnt & ~req:
                    errors.append(f"gnt_o {gnt:#x} for req {req:#x}: not one-hot within req")
                if gv != int(req != 0) or gv != int(gnt != 0):
                    errors.append(f"gnt_valid_o {gv} with req {req:#x} gnt {gnt:#x}")
                if gnt and gnt != (1 << gi):
                    errors.append(f"gnt_idx_o {gi} for gnt_o {gnt:#x}")
                ack = gv == 1 and rng.random() < p_ack
                dut.ack_i.value = int(ack)
                if gnt:
                    g = gnt.bit_length() - 1
                    ok = {s for s in states if pick(req, s[0], n) == g}
                    if not ok:
                        errors.append(f"weights {weights}: req {req:#x} granted {g}, model "
                                      f"states {sorted(states, key=str)} grant "
                                      f"{[pick(req, s[0], n) for s in states]}")
                        ok = {(g, g, 0)}
                    states = ok
                    if ack:
                        states = {step(s, g, weights, n) for s in states}
                        if phase == 0:
                            if runs and runs[-1][0] == g:
                                runs[-1][1] += 1
                            else:
                                runs.append([g, 1])
            await FallingEdge(dut.clk_i)
            dut.ack_i.value = 0
        # Weight counts: every complete run (not the first, which may start mid-way) has
        # exactly the requester's weight, and runs follow index order.
        for k, (g, length) in enumerate(runs[1:-1], start=1):
            if length != max(weights[g], 1):
                errors.append(f"weights {weights}: run of {length} acks for requester {g}")
            if runs[k + 1][0] != (g + 1) % n:
                errors.append(f"weights {weights}: requester {runs[k + 1][0]} after {g}")
        dut._log.info(f"weights {weights}: runs {runs[:12]}")
    await RisingEdge(dut.clk_i)
    for e in errors[:20]:
        dut._log.error(e)
    assert not errors, f"{len(errors)} errors, first: {errors[0]}"
