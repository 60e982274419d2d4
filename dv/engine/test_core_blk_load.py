"""Core test: whole padded blocks loaded in one cycle (blk_core_*, the sequencer's port).

Blocks arrive through the block port in the buffer's entry layout: SHA-256 pairs (both lanes
in one load, and one lane per load), SHA-512, SHA3-256 (17 lanes of 21 entries), and passes
whose blocks come from the word port between them. Every digest is compared with hashlib.
"""

import hashlib

import cocotb

import core_ref as ref
from core_tb import (split, CoreTb, CALG_SHA256, CALG_SHA512, CALG_KECCAK, CINIT_IV, half,
                     digest32, digest64, keccak_bytes)


def w32_entries(lo_blk, hi_blk):
    ent = [0] * 21
    for i in range(16):
        lo = int.from_bytes(lo_blk[4 * i:4 * i + 4], "big") if lo_blk else 0
        hi = int.from_bytes(hi_blk[4 * i:4 * i + 4], "big") if hi_blk else 0
        ent[i] = (hi << 32) | lo
    return ent


@cocotb.test()
async def core_blk_load(dut):
    tb = CoreTb(dut, 305)
    await tb.start()
    tb.sqz_stall = 0.2
    rng = tb.rng
    n = 0
    for _ in range(2):
        # SHA-256 pair of equal block counts, both lanes in each load.
        nb = rng.randint(1, 3)
        msgs = [bytes(rng.getrandbits(8) for _ in range(64 * nb - 9 - rng.randint(0, 40)))
                for _ in range(2)]
        blks = [split(ref.sha2_pad(m, 64), 64) for m in msgs]
        assert len(blks[0]) == len(blks[1]) == nb
        await tb.cmd(CALG_SHA256, 3, CINIT_IV)
        for b in range(nb):
            last = 3 if b == nb - 1 else 0
            await tb.blk(w32_entries(blks[0][b], blks[1][b]), 3, last)
        got, n = await tb.lane_states(n)
        for lane in (0, 1):
            assert digest32(half(got[lane], lane)) == hashlib.sha256(msgs[lane]).digest(), \
                f"block loads, pair lane {lane}, seed {tb.seed}"
        # SHA-256 lane 1 alone, one lane per load, then a word-fed pass.
        m = bytes(rng.getrandbits(8) for _ in range(rng.randint(0, 150)))
        bl = split(ref.sha2_pad(m, 64), 64)
        await tb.cmd(CALG_SHA256, 2, CINIT_IV)
        for b, blk in enumerate(bl):
            await tb.blk(w32_entries(None, blk), 2, 2 if b == len(bl) - 1 else 0)
        m2 = bytes(rng.getrandbits(8) for _ in range(rng.randint(0, 150)))
        await tb.cmd(CALG_SHA256, 1, CINIT_IV)
        await tb.blocks(split(ref.sha2_pad(m2, 64), 64), "w32", 0)
        got, n = await tb.lane_states(n)
        assert digest32(half(got[1], 1)) == hashlib.sha256(m).digest(), \
            f"block loads lane 1, seed {tb.seed}"
        assert digest32(half(got[0], 0)) == hashlib.sha256(m2).digest(), \
            f"words after block loads, seed {tb.seed}"
        # SHA-512 and SHA3-256.
        m = bytes(rng.getrandbits(8) for _ in range(rng.randint(0, 300)))
        bl = split(ref.sha2_pad(m, 128), 128)
        await tb.cmd(CALG_SHA512, 1, CINIT_IV)
        for b, blk in enumerate(bl):
            ent = [int.from_bytes(blk[8 * i:8 * i + 8], "big") for i in range(16)] + [0] * 5
            await tb.blk(ent, 1, 1 if b == len(bl) - 1 else 0)
        n += 1
        cap = await tb.wait_captures(n)
        assert digest64(cap[4]) == hashlib.sha512(m).digest(), f"SHA-512 loads, seed {tb.seed}"
        m = bytes(rng.getrandbits(8) for _ in range(rng.randint(0, 400)))
        bl = split(ref.sha3_pad(m, 136), 136)
        await tb.cmd(CALG_KECCAK, 1, CINIT_IV, rate=17)
        for b, blk in enumerate(bl):
            ent = [int.from_bytes(blk[8 * i:8 * i + 8], "little") for i in range(17)]
            ent += [rng.getrandbits(64) for _ in range(4)]  # above the rate: ignored
            await tb.blk(ent, 1, 1 if b == len(bl) - 1 else 0)
        n += 1
        cap = await tb.wait_captures(n)
        assert keccak_bytes(cap[4], 32) == hashlib.sha3_256(m).digest(), \
            f"SHA3-256 loads, seed {tb.seed}"
