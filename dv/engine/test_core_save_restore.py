"""Core test: context save after a pass and restore into a new pass (CINIT_RESTORE).

A message M = A || B, A a whole number of blocks. Pass 1 absorbs A from the IV; the core then
idles and the test reads its state through the save port (ctx_core_rd_idx_i), which must be
the chaining value (SHA-2) or the Keccak state after A (core_ref). Pass 2 restores those words
through ctx_core_* and absorbs the padded rest of M; its final state must give the digest of
the whole of M (hashlib). Cases: SHA-256 in lane 0 alone, in lane 1 alone, SHA-512, SHA3-256,
random lengths and squeeze stalls.
"""

import hashlib

import cocotb

import core_ref as ref
from core_tb import (split, CoreTb, CALG_SHA256, CALG_SHA512, CALG_KECCAK, CINIT_IV, CINIT_RESTORE,
                     half, digest32, digest64, keccak_bytes)


@cocotb.test()
async def core_save_restore(dut):
    tb = CoreTb(dut, 301)
    await tb.start()
    tb.sqz_stall = 0.3
    rng = tb.rng
    n = 0
    for case in range(3):
        for lane in (0, 1):
            a = bytes(rng.getrandbits(8) for _ in range(64 * rng.randint(1, 3)))
            msg = a + bytes(rng.getrandbits(8) for _ in range(rng.randint(0, 150)))
            rest = ref.sha2_pad(msg, 64)[len(a):]
            await tb.cmd(CALG_SHA256, 1 << lane, CINIT_IV)
            await tb.blocks(split(a, 64), "w32", lane)
            n += 1
            await tb.wait_captures(n)
            saved = await tb.save(8)
            assert half(saved, lane) == ref.sha2_chain(ref.IV256, a, 64), \
                f"SHA-256 lane {lane}: saved chaining value wrong, seed {tb.seed}"
            await tb.cmd(CALG_SHA256, 1 << lane, CINIT_RESTORE)
            await tb.restore(saved)
            await tb.blocks(split(rest, 64), "w32", lane)
            n += 1
            cap = await tb.wait_captures(n)
            assert cap[0] == 1 << lane
            assert digest32(half(cap[4], lane)) == hashlib.sha256(msg).digest(), \
                f"SHA-256 lane {lane} after restore: wrong digest, case {case}, seed {tb.seed}"
        # SHA-512
        a = bytes(rng.getrandbits(8) for _ in range(128 * rng.randint(1, 2)))
        msg = a + bytes(rng.getrandbits(8) for _ in range(rng.randint(0, 300)))
        rest = ref.sha2_pad(msg, 128)[len(a):]
        await tb.cmd(CALG_SHA512, 1, CINIT_IV)
        await tb.blocks(split(a, 128), "w64")
        n += 1
        await tb.wait_captures(n)
        saved = await tb.save(8)
        assert saved == ref.sha2_chain(ref.IV512, a, 128), f"SHA-512 saved state, seed {tb.seed}"
        await tb.cmd(CALG_SHA512, 1, CINIT_RESTORE)
        await tb.restore(saved)
        await tb.blocks(split(rest, 128), "w64")
        n += 1
        cap = await tb.wait_captures(n)
        assert digest64(cap[4]) == hashlib.sha512(msg).digest(), f"SHA-512, seed {tb.seed}"
        # SHA3-256: rate 17 lanes (136 bytes)
        a = bytes(rng.getrandbits(8) for _ in range(136 * rng.randint(1, 2)))
        msg = a + bytes(rng.getrandbits(8) for _ in range(rng.randint(0, 300)))
        rest = ref.sha3_pad(msg, 136)[len(a):]
        await tb.cmd(CALG_KECCAK, 1, CINIT_IV, rate=17)
        await tb.blocks(split(a, 136), "kec")
        n += 1
        await tb.wait_captures(n)
        saved = await tb.save(25)
        assert saved == ref.keccak_absorb([0] * 25, a, 136), f"Keccak saved state, seed {tb.seed}"
        await tb.cmd(CALG_KECCAK, 1, CINIT_RESTORE, rate=17)
        await tb.restore(saved)
        await tb.blocks(split(rest, 136), "kec")
        n += 1
        cap = await tb.wait_captures(n)
        assert keccak_bytes(cap[4], 32) == hashlib.sha3_256(msg).digest(), \
            f"SHA3-256 after restore, seed {tb.seed}"
