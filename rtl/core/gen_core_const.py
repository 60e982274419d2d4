#!/usr/bin/env python3
"""Generate rtl/core/hce_core_const_pkg.sv: the constant tables of the unified hash core.

The tables are computed here from their definitions, never typed in:
  - SHA-256 and SHA-512 round constants K: the first 32 or 64 bits of the fractional parts of
    the cube roots of the first 64 or 80 primes (FIPS 180-4, sections 4.2.2 and 4.2.3).
  - SHA-224, SHA-256, SHA-384 and SHA-512 initial hash values from the fractional parts of the
    square roots of primes (FIPS 180-4, sections 5.3.2 to 5.3.5), and the SHA-512/224 and
    SHA-512/256 values from the SHA-512/t IV generation function (FIPS 180-4, section 5.3.6).
  - Keccak-f[1600] round constants from the rc(t) LFSR (FIPS 202, section 3.2.5, Algorithms 5
    and 6).
The script checks its own SHA-512 against hashlib before it writes anything.
Usage: python3 rtl/core/gen_core_const.py   (writes the package beside this script)
"""

import hashlib
from pathlib import Path

MASK64 = (1 << 64) - 1


def primes(count):
    """Return the first `count` primes."""
    found = []
    cand = 2
    while len(found) < count:
        if all(cand % p for p in found if p * p <= cand):
            found.append(cand)
        cand += 1
    return found


def iroot(value, k):
    """Integer k-th root: the largest r with r**k <= value."""
    lo, hi = 0, 1 << (value.bit_length() // k + 2)
    while lo < hi:
        mid = (lo + hi + 1) // 2
        if mid ** k <= value:
            lo = mid
        else:
            hi = mid - 1
    return lo


def frac_bits(prime, k, bits):
    """First `bits` bits of the fractional part of prime ** (1/k)."""
    return iroot(prime << (k * bits), k) & ((1 << bits) - 1)


def frac64(prime, k):
    return frac_bits(prime, k, 64)


P80 = primes(80)
K256 = [frac_bits(p, 3, 32) for p in P80[:64]]
K512 = [frac64(p, 3) for p in P80]
IV256 = [frac_bits(p, 2, 32) for p in P80[:8]]
IV224 = [frac64(p, 2) & 0xFFFFFFFF for p in P80[8:16]]
IV384 = [frac64(p, 2) for p in P80[8:16]]
IV512 = [frac64(p, 2) for p in P80[:8]]


def rotr64(x, n):
    return ((x >> n) | (x << (64 - n))) & MASK64


def sha512_blocks(msg, iv):
    """Plain SHA-512 (FIPS 180-4, section 6.4) from a given IV; returns the eight words."""
    length = len(msg) * 8
    msg = msg + b"\x80" + b"\x00" * ((111 - len(msg)) % 128) + length.to_bytes(16, "big")
    h = list(iv)
    for off in range(0, len(msg), 128):
        w = [int.from_bytes(msg[off + 8 * i:off + 8 * i + 8], "big") for i in range(16)]
        for t in range(16, 80):
            s0 = rotr64(w[t - 15], 1) ^ rotr64(w[t - 15], 8) ^ (w[t - 15] >> 7)
            s1 = rotr64(w[t - 2], 19) ^ rotr64(w[t - 2], 61) ^ (w[t - 2] >> 6)
            w.append((s1 + w[t - 7] + s0 + w[t - 16]) & MASK64)
        a, b, c, d, e, f, g, hh = h
        for t in range(80):
            t1 = (hh + (rotr64(e, 14) ^ rotr64(e, 18) ^ rotr64(e, 41))
                  + ((e & f) ^ (~e & g)) + K512[t] + w[t]) & MASK64
            t2 = ((rotr64(a, 28) ^ rotr64(a, 34) ^ rotr64(a, 39))
                  + ((a & b) ^ (a & c) ^ (b & c))) & MASK64
            hh, g, f, e, d, c, b, a = g, f, e, (d + t1) & MASK64, c, b, a, (t1 + t2) & MASK64
        h = [(x + y) & MASK64 for x, y in zip(h, [a, b, c, d, e, f, g, hh])]
    return h


def sha512_t_iv(t):
    """SHA-512/t IV generation function (FIPS 180-4, section 5.3.6)."""
    iv = [x ^ 0xA5A5A5A5A5A5A5A5 for x in IV512]
    return sha512_blocks(f"SHA-512/{t}".encode(), iv)


def keccak_rc():
    """The 24 round constants of Keccak-f[1600] (FIPS 202, Algorithms 5 and 6)."""
    def rc_bit(t):
        if t % 255 == 0:
            return 1
        r = [1, 0, 0, 0, 0, 0, 0, 0]
        for _ in range(t % 255):
            r = [0] + r
            r[0] ^= r[8]
            r[4] ^= r[8]
            r[5] ^= r[8]
            r[6] ^= r[8]
            r = r[:8]
        return r[0]
    out = []
    for ir in range(24):
        value = 0
        for j in range(7):
            value |= rc_bit(j + 7 * ir) << ((1 << j) - 1)
        out.append(value)
    return out


def self_check():
    digest = b"".join(x.to_bytes(8, "big") for x in sha512_blocks(b"abc", IV512))
    assert digest == hashlib.sha512(b"abc").digest(), "SHA-512 constants do not reproduce hashlib"
    digest = b"".join(x.to_bytes(8, "big") for x in sha512_blocks(b"abc", sha512_t_iv(256)))
    assert digest[:32] == hashlib.new("sha512_256", b"abc").digest(), "SHA-512/256 IV wrong"
    digest = b"".join(x.to_bytes(8, "big") for x in sha512_blocks(b"abc", sha512_t_iv(224)))
    assert digest[:28] == hashlib.new("sha512_224", b"abc").digest(), "SHA-512/224 IV wrong"
    digest = b"".join(x.to_bytes(8, "big") for x in sha512_blocks(b"abc", IV384))
    assert digest[:48] == hashlib.sha384(b"abc").digest(), "SHA-384 IV wrong"


def main():
    self_check()
    rc = keccak_rc()
    rom = [(k << 32) | k for k in K256] + K512 + rc
    ivs = {
        "CALG_SHA224": IV224,
        "CALG_SHA256": IV256,
        "CALG_SHA384": IV384,
        "CALG_SHA512": IV512,
        "CALG_SHA512_224": sha512_t_iv(224),
        "CALG_SHA512_256": sha512_t_iv(256),
    }
    lines = [
        "// Generated by rtl/core/gen_core_const.py; do not edit. Run the script to regenerate.",
        "//",
        "// Function: constant tables of the unified hash core. const_rom() holds the SHA-224/256",
        "// round constants K (FIPS 180-4, section 4.2.2; each 32-bit constant in both halves for",
        "// the two lanes) at ROM_BASE_SHA256, the SHA-384/512 constants (section 4.2.3) at",
        "// ROM_BASE_SHA512 and the Keccak-f[1600] round constants (FIPS 202, section 3.2.5) at",
        "// ROM_BASE_KECCAK. sha2_iv() returns the initial hash value H(0) of a SHA-2 function",
        "// (FIPS 180-4, sections 5.3.2 to 5.3.6); 32-bit values sit in bits 31:0.",
        "// Latency and handshakes: none (constants only).",
        "",
        "`default_nettype none",
        "",
        "package hce_core_const_pkg;",
        "",
        f"  localparam int unsigned ROM_DEPTH = {len(rom)};",
        "  localparam int unsigned ROM_ADDR_W = 8;",
        "  localparam int unsigned ROM_BASE_SHA256 = 0;",
        f"  localparam int unsigned ROM_BASE_SHA512 = {len(K256)};",
        f"  localparam int unsigned ROM_BASE_KECCAK = {len(K256) + len(K512)};",
        "  localparam int unsigned IV_WORDS = 8;",
        "",
        "  // Constant ROM word at addr; zero past the last entry. Written as a case so that",
        "  // synthesis maps it to logic, not to a memory.",
        "  function automatic logic [63:0] const_rom(logic [ROM_ADDR_W-1:0] addr);",
        "    logic [63:0] value;",
        "    unique case (addr)",
    ]
    for i, value in enumerate(rom):
        lines.append(f"      8'd{i}: value = 64'h{value:016x};")
    lines.append("      default: value = '0;")
    lines.append("    endcase")
    lines.append("    return value;")
    lines.append("  endfunction")
    lines.append("")
    lines.append("  // Initial hash value H(0) of a SHA-2 function, word i in element i.")
    lines.append("  function automatic logic [IV_WORDS-1:0][63:0] sha2_iv(hce_pkg::core_alg_e alg);")
    lines.append("    logic [IV_WORDS-1:0][63:0] iv;")
    lines.append("    unique case (alg)")
    for name, words in ivs.items():
        lines.append(f"      hce_pkg::{name}: begin")
        for i, word in enumerate(words):
            lines.append(f"        iv[{i}] = 64'h{word:016x};")
        lines.append("      end")
    lines.append("      default: iv = '0;")
    lines.append("    endcase")
    lines.append("    return iv;")
    lines.append("  endfunction")
    lines.append("")
    lines.append("endpackage")
    lines.append("")
    lines.append("`default_nettype wire")
    out = Path(__file__).resolve().parent / "hce_core_const_pkg.sv"
    out.write_text("\n".join(lines) + "\n")


if __name__ == "__main__":
    main()
