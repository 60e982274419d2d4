"""Chaining values and states for the core-level tests, from the reference model.

The core-level tests need the state after part of a message (a midstate, a saved context)
as well as whole digests: these come from the reference model's SHA-2 compression (FIPS
180-4, sections 6.2.2 and 6.4.2) and Keccak-f[1600] (FIPS 202, section 3), dv/model, which
its own tests check against hashlib; the tests compare whole-message digests with hashlib.
Padding: FIPS 180-4 section 5.1, and the SHA-3 domain bits with pad10*1 (FIPS 202, sections
5.1 and 6.1) in byte form.
"""

from model import hce_ctx_model as cm
from model import hce_hash_model as hm

M32 = (1 << 32) - 1
M64 = (1 << 64) - 1
IV256 = list(cm.SHA2_IV[hm.MODE_SHA256])
IV512 = list(cm.SHA2_IV[hm.MODE_SHA512])


def sha2_pad(msg, block_bytes):
    """The whole message padded (64- or 128-byte blocks)."""
    mode = hm.MODE_SHA256 if block_bytes == 64 else hm.MODE_SHA512
    whole = len(msg) - len(msg) % block_bytes
    return msg[:whole] + cm._sha2_padded(mode, msg[whole:], len(msg))


def sha2_chain(h, data, block_bytes):
    """Chaining value after compressing the whole blocks of data from h."""
    mode = hm.MODE_SHA256 if block_bytes == 64 else hm.MODE_SHA512
    return cm._sha2_chain(mode, list(h), data)


def sha3_pad(msg, rate_bytes):
    out = bytearray(msg) + b"\x06"
    while len(out) % rate_bytes:
        out.append(0)
    out[-1] |= 0x80
    return bytes(out)


def keccak_absorb(lanes, data, rate_bytes):
    """The 25 lanes after absorbing the whole rate blocks of data."""
    return cm._absorb_blocks(lanes, data, rate_bytes)
