"""Core test: a pass that goes on from the state left by the previous pass (CINIT_KEEP).

Pass 1 absorbs the whole blocks A of a message from the IV; pass 2, with CINIT_KEEP, absorbs
the padded rest and must give the digest of the whole message (hashlib), for SHA-256 (lane
0), SHA-512 and SHA3-256. The state offered after pass 1 must be the chaining value after A
(core_ref).
"""

import hashlib

import cocotb

import core_ref as ref
from core_tb import (split, CoreTb, CALG_SHA256, CALG_SHA512, CALG_KECCAK, CINIT_IV, CINIT_KEEP,
                     half, digest32, digest64, keccak_bytes)


@cocotb.test()
async def core_keep(dut):
    tb = CoreTb(dut, 303)
    await tb.start()
    tb.sqz_stall = 0.3
    rng = tb.rng
    n = 0
    cases = [(CALG_SHA256, 64, "w32", 0, hashlib.sha256), (CALG_SHA512, 128, "w64", 0,
                                                            hashlib.sha512),
             (CALG_KECCAK, 136, "kec", 17, hashlib.sha3_256)]
    for _ in range(2):
        for alg, size, fmt, rate, hfun in cases:
            a = bytes(rng.getrandbits(8) for _ in range(size * rng.randint(1, 2)))
            msg = a + bytes(rng.getrandbits(8) for _ in range(rng.randint(0, 2 * size)))
            if alg == CALG_KECCAK:
                rest = ref.sha3_pad(msg, size)[len(a):]
                mid = ref.keccak_absorb([0] * 25, a, size)[:21]
            else:
                rest = ref.sha2_pad(msg, size)[len(a):]
                mid = ref.sha2_chain(ref.IV256 if size == 64 else ref.IV512, a, size)
            await tb.cmd(alg, 1, CINIT_IV, rate=rate)
            await tb.blocks(split(a, size), fmt)
            n += 1
            cap = await tb.wait_captures(n)
            got = half(cap[4], 0) if fmt == "w32" else cap[4][:len(mid)]
            assert got == mid, f"state after the first pass, alg {alg}, seed {tb.seed}"
            await tb.cmd(alg, 1, CINIT_KEEP, rate=rate)
            await tb.blocks(split(rest, size), fmt)
            n += 1
            cap = await tb.wait_captures(n)
            if fmt == "w32":
                dig = digest32(half(cap[4], 0))
            elif fmt == "w64":
                dig = digest64(cap[4])
            else:
                dig = keccak_bytes(cap[4], 32)
            assert dig == hfun(msg).digest(), f"CINIT_KEEP pass, alg {alg}, seed {tb.seed}"
