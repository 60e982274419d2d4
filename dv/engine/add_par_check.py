"""Predicted adder-sum parity of the unified core (core microarchitecture, "Parity"), on the
wrapper hce_add_par_formal (dv/formal) in Verilator.

The specification: the parity of each 32-bit half of an adder's sum is predicted from the
operands' half parities and the parity of the carries into that half, and equals the parity
of the sum for any operand values, in 64-bit mode and with the carry split at bit 32
(dual-lane SHA-224/256). The wrapper's concurrent assertions check that for the adder, the
round's a and e, the schedule's W(t+16), h + K + W and d + h + K + W and the chaining
update's two sums, and that the chaining registers' stored parity agrees with their data
unless an injection was applied, and disagrees after one. This test drives them: corner
operands (0, all ones, carry chains across bit 32 and through a whole half, alternating
bits, a + ~a, a + -a) and random ones, in both modes, and, from Python, checks the adder's
sum against a + b (per part when split) and its predicted half parities against the
parities of that sum. The chaining registers get random operations within their contract
(at most one of zero, IV load, word write and update step; random halves active and
zeroized) and random injections (parity or data bit, armed only while every half agrees):
bad_o must be 0 until an injection and nonzero right after it, until the next zeroization.
Seed: HCE_SEED (printed); watchdog: the cocotb timeout.
"""

import os
import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, ReadOnly, RisingEdge

W = 64
HW = 32
MASK = (1 << W) - 1
HMASK = (1 << HW) - 1
CORNERS = [0, MASK, 1, 1 << 31, 1 << 32, (1 << 32) - 1, (1 << 63), MASK >> 1, HMASK << 32,
           0x5555555555555555, 0xAAAAAAAAAAAAAAAA, 0x00000000FFFFFFFF, 0xFFFFFFFF00000000,
           0x7FFFFFFF7FFFFFFF, 0x8000000080000000, 0xFFFFFFFEFFFFFFFF, 0x0123456789ABCDEF]
CYCLES = 4000


def par_halves(x):
    """{upper, lower} even parity of the two 32-bit halves, as a 2-bit value."""
    lo = bin(x & HMASK).count("1") & 1
    hi = bin((x >> HW) & HMASK).count("1") & 1
    return (hi << 1) | lo


def ref_sum(a, b, split):
    """a + b modulo 2^64, or each 32-bit half modulo 2^32 when split."""
    if split:
        hi = ((a >> HW) + (b >> HW)) & HMASK
        lo = ((a & HMASK) + (b & HMASK)) & HMASK
        return (hi << HW) | lo
    return (a + b) & MASK


def operand(rng):
    r = rng.random()
    if r < 0.4:
        return rng.choice(CORNERS)
    if r < 0.5:
        return (rng.choice(CORNERS) ^ (1 << rng.randrange(W))) & MASK
    return rng.getrandbits(W)


def pack(words):
    v = 0
    for k, w in enumerate(words):
        v |= (w & MASK) << (W * k)
    return v


@cocotb.test(timeout_time=200, timeout_unit="ms")
async def add_parity(dut):
    seed = int(os.environ.get("HCE_SEED", "1"))
    rng = random.Random(0xADD0 + seed)
    print(f"add_parity: seed HCE_SEED={seed} (rerun with that HCE_SEED)", flush=True)
    # Every input is driven, reset low, before the first clock edge, so that no property
    # samples the simulator's random initial values.
    for name in ("add_a_i", "add_b_i", "add_split_i", "rnd_i", "sch_i", "w32_sig_i",
                 "w32_add_i", "zero_i", "iv_load_i", "iv_i", "wr_i", "wr_idx_i", "wr_data_i",
                 "upd_i", "var_a_i", "var_e_i", "w32_i", "half_act_i", "zero_half_i",
                 "inj_i"):
        getattr(dut, name).value = 0
    dut.rst_ni.value = 0
    cocotb.start_soon(Clock(dut.clk_i, 2, unit="ns").start(start_high=False))
    for _ in range(3):
        await RisingEdge(dut.clk_i)
    await FallingEdge(dut.clk_i)
    dut.rst_ni.value = 1
    errors = []
    corner_pairs = [(a, b) for a in CORNERS for b in CORNERS]
    injected = 0
    detected = 0
    dirty = False                      # an injection was applied since the last zeroization
    pending = False                    # an injection is armed this cycle
    modes = {0: 0, 1: 0}
    for cyc in range(CYCLES + len(corner_pairs)):
        await FallingEdge(dut.clk_i)
        if cyc < len(corner_pairs):
            a, b = corner_pairs[cyc]
        else:
            a, b = operand(rng), operand(rng)
        split = rng.randrange(2)
        modes[split] += 1
        dut.add_a_i.value = a
        dut.add_b_i.value = b
        dut.add_split_i.value = split
        w32 = rng.randrange(2)
        dut.w32_sig_i.value = w32
        dut.w32_add_i.value = w32
        dut.rnd_i.value = pack([operand(rng) for _ in range(8)])
        dut.sch_i.value = pack([operand(rng) for _ in range(8)])
        # Chaining registers: one operation at most, within the contract.
        bad = int(dut.bad_o.value)
        op = rng.choices(["none", "zero", "iv", "wr", "upd"], [2, 1, 2, 2, 6])[0]
        dut.zero_i.value = int(op == "zero")
        dut.iv_load_i.value = rng.randrange(1, 4) if op == "iv" else 0
        dut.iv_i.value = pack([operand(rng) for _ in range(8)])
        dut.wr_i.value = int(op == "wr")
        dut.wr_idx_i.value = rng.randrange(8)
        dut.wr_data_i.value = operand(rng)
        dut.upd_i.value = int(op == "upd")
        dut.var_a_i.value = operand(rng)
        dut.var_e_i.value = operand(rng)
        dut.w32_i.value = rng.randrange(2)
        dut.half_act_i.value = rng.choice([3, 3, 1, 2, 0])
        dut.zero_half_i.value = rng.choice([0, 0, 0, 0, 1, 2])
        # hce_core_pkg::par_arm_t: arm0[18], arm1[17], word0[16:12], word1[11:7], check[6],
        # bit_idx[5:0] (bit 5 names the half).
        arm = cyc > 2 and not dirty and bad == 0 and rng.random() < 0.05
        pending = arm
        if arm:
            word0 = rng.randrange(8)
            check = rng.randrange(2)
            bit_idx = rng.randrange(64)
            dut.inj_i.value = (1 << 18) | (word0 << 12) | (check << 6) | bit_idx
        else:
            dut.inj_i.value = 0
        await ReadOnly()
        got = int(dut.add_sum_o.value)
        want = ref_sum(a, b, split)
        if got != want and len(errors) < 20:
            errors.append(f"cycle {cyc}: {a:016x} + {b:016x} split {split}: sum {got:016x}, "
                          f"expected {want:016x}")
        pred = par_halves(a) ^ par_halves(b) ^ int(dut.add_cy_par_o.value)
        if pred != par_halves(want) and len(errors) < 20:
            errors.append(f"cycle {cyc}: {a:016x} + {b:016x} split {split}: predicted half "
                          f"parities {pred:02b}, parities of the sum {par_halves(want):02b}")
        hit = pending and int(dut.inj_hit_o.value)
        zero = op == "zero"
        await RisingEdge(dut.clk_i)
        await ReadOnly()
        bad_next = int(dut.bad_o.value)
        if hit:
            injected += 1
            dirty = True
            if bad_next == 0:
                errors.append(f"cycle {cyc}: an injection was applied and every chaining "
                              f"word half still agrees with its parity")
            else:
                detected += 1
        elif zero:
            dirty = False
        if not dirty and bad_next != 0 and len(errors) < 20:
            errors.append(f"cycle {cyc}: chaining registers disagree with their parity "
                          f"(bad_o {bad_next:04x}) without an injection")
    print(f"add_parity: {CYCLES + len(corner_pairs)} cycles, {len(corner_pairs)} corner "
          f"operand pairs, split/64-bit cycles {modes[1]}/{modes[0]}, {injected} chaining "
          f"injections applied, {detected} seen in bad_o", flush=True)
    assert injected > 0, "no injection was applied"
    assert not errors, "\n".join(errors)
