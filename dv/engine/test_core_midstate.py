"""Core test: passes from a midstate loaded in one cycle (CINIT_MIDSTATE, mid_core_*).

The midstate is the chaining value after a first block, computed by core_ref; the pass absorbs
the padded rest and must give the digest of the whole message (hashlib). Cases: a SHA-256 pair
(both halves of one midstate), SHA-256 in lane 1 alone, SHA-512; then eight back-to-back
one-block SHA-256 midstate passes, whose commands, midstates and blocks the core must take
while the previous pass runs: at most 66 cycles per pass (the second chaining register set;
a pass that waited for the previous capture and a load would cost more).
"""

import hashlib

import cocotb

import core_ref as ref
from core_tb import (split, CoreTb, CALG_SHA256, CALG_SHA512, CINIT_MIDSTATE, half, join_halves,
                     digest32, digest64)


@cocotb.test()
async def core_midstate(dut):
    tb = CoreTb(dut, 302)
    await tb.start()
    tb.sqz_stall = 0.2
    rng = tb.rng
    n = 0
    # SHA-256 pair from one midstate with both halves.
    msgs = [bytes(rng.getrandbits(8) for _ in range(64 + rng.randint(0, 200))) for _ in range(2)]
    mids = [ref.sha2_chain(ref.IV256, m[:64], 64) for m in msgs]
    rests = [split(ref.sha2_pad(m, 64)[64:], 64) for m in msgs]
    await tb.cmd(CALG_SHA256, 3, CINIT_MIDSTATE)
    await tb.mid(join_halves(mids[0], mids[1]), 3)
    for b in range(max(len(r) for r in rests)):
        for lane in (0, 1):
            if b < len(rests[lane]):
                await tb.blocks([rests[lane][b]], "w32", lane, final=b == len(rests[lane]) - 1)
    got, n = await tb.lane_states(n)
    for lane in (0, 1):
        assert digest32(half(got[lane], lane)) == hashlib.sha256(msgs[lane]).digest(), \
            f"SHA-256 pair from a midstate, lane {lane}, seed {tb.seed}"
    # Lane 1 alone.
    m = bytes(rng.getrandbits(8) for _ in range(64 + rng.randint(0, 100)))
    await tb.cmd(CALG_SHA256, 2, CINIT_MIDSTATE)
    await tb.mid(join_halves([0] * 8, ref.sha2_chain(ref.IV256, m[:64], 64)), 2)
    await tb.blocks(split(ref.sha2_pad(m, 64)[64:], 64), "w32", 1)
    n += 1
    cap = await tb.wait_captures(n)
    assert cap[0] == 2 and digest32(half(cap[4], 1)) == hashlib.sha256(m).digest(), \
        f"SHA-256 lane 1 from a midstate, seed {tb.seed}"
    # SHA-512.
    m = bytes(rng.getrandbits(8) for _ in range(128 + rng.randint(0, 300)))
    await tb.cmd(CALG_SHA512, 1, CINIT_MIDSTATE)
    await tb.mid(ref.sha2_chain(ref.IV512, m[:128], 128), 1)
    await tb.blocks(split(ref.sha2_pad(m, 128)[128:], 128), "w64")
    n += 1
    cap = await tb.wait_captures(n)
    assert digest64(cap[4]) == hashlib.sha512(m).digest(), f"SHA-512 midstate, seed {tb.seed}"
    # Back to back: one-block passes from one cached midstate (a hash chain's prefix).
    tb.sqz_stall = 0.0
    prefix = bytes(rng.getrandbits(8) for _ in range(64))
    mid = ref.sha2_chain(ref.IV256, prefix, 64)
    tails = [bytes(rng.getrandbits(8) for _ in range(rng.randint(0, 55))) for _ in range(8)]
    first = n
    for tail in tails:
        blk = ref.sha2_pad(prefix + tail, 64)[64:]
        await tb.cmd(CALG_SHA256, 1, CINIT_MIDSTATE)
        await tb.mid(join_halves(mid, [0] * 8), 1)
        await tb.blocks([blk], "w32", 0)
    await tb.wait_captures(first + len(tails))
    for k, tail in enumerate(tails):
        cap = tb.captures[first + k]
        assert digest32(half(cap[4], 0)) == hashlib.sha256(prefix + tail).digest(), \
            f"back-to-back midstate pass {k}, seed {tb.seed}"
    # From the first pass's capture to the last's: the passes in between cost the rest.
    per_pass = (tb.captures[-1][5] - tb.captures[first][5]) / (len(tails) - 1)
    print(f"PERF core_b2b_midstate_sha256_cycles_per_pass {per_pass:.1f} (limit 66)", flush=True)
    assert per_pass <= 66, f"midstate passes not overlapped: {per_pass:.1f} cycles per pass"
