"""Keccak-f[1600], the Keccak sponge and the SP 800-185 encodings, in plain Python.

Written from FIPS 202 ("SHA-3 Standard: Permutation-Based Hash and Extendable-Output
Functions") sections 3.2 (step mappings), 3.3 (KECCAK-p), 4 (sponge construction), 5.1
(pad10*1), 6 (SHA-3 and SHAKE) and B.1 (bit and byte order), and NIST SP 800-185 ("SHA-3
Derived Functions") sections 2.3 (left_encode, right_encode, encode_string, bytepad), 3
(cSHAKE) and 4 (KMAC, KMACXOF). It exists because hashlib has no cSHAKE or raw sponge and
the third-party KMAC refuses short keys and tags; the self-checks in dv/model/test_model.py
compare it with hashlib, pycryptodome and the openssl command line wherever those apply.

The state is 25 lanes of 64 bits, lane (x, y) at index x + 5 * y; bytes enter and leave each
lane little-endian (FIPS 202 section B.1).
"""

LANES = 25
LANE_MASK = (1 << 64) - 1

# Domain separation and the first padding bit, as one byte (FIPS 202 sections 6.1, 6.2 and
# B.2; SP 800-185 section 3.3): SHA-3 appends 01, SHAKE 1111, cSHAKE 00, then pad10*1 adds 1.
SUFFIX_SHA3 = 0x06
SUFFIX_SHAKE = 0x1F
SUFFIX_CSHAKE = 0x04


def _rc_bit(t):
    """rc(t) of FIPS 202 algorithm 5: the output bit of an 8-bit LFSR after t steps."""
    if t % 255 == 0:
        return 1
    r = 0x01  # R = 10000000 with R[0] in bit 0
    for _ in range(t % 255):
        r <<= 1  # R = 0 || R
        if r & 0x100:  # R[8] feeds R[0], R[4], R[5], R[6]
            r ^= 0x171
        r &= 0xFF
    return r & 1


def _round_constants():
    """RC for rounds 0..23 of KECCAK-f[1600] (FIPS 202 algorithm 6, l = 6)."""
    consts = []
    for ir in range(24):
        rc = 0
        for j in range(7):
            if _rc_bit(j + 7 * ir):
                rc |= 1 << ((1 << j) - 1)
        consts.append(rc)
    return consts


def _rho_offsets():
    """Rotation of each lane in rho (FIPS 202 algorithm 2), indexed x + 5 * y."""
    offs = [0] * LANES
    x, y = 1, 0
    for t in range(24):
        offs[x + 5 * y] = ((t + 1) * (t + 2) // 2) % 64
        x, y = y, (2 * x + 3 * y) % 5
    return offs


ROUND_CONSTANTS = _round_constants()
RHO_OFFSETS = _rho_offsets()
# pi (FIPS 202 algorithm 3): A'[x, y] = A[(x + 3y) mod 5, x]; as a destination for each source
# lane: source (x, y) goes to (y, (2x + 3y) mod 5).
PI_DEST = [0] * LANES
for _x in range(5):
    for _y in range(5):
        PI_DEST[_x + 5 * _y] = _y + 5 * ((2 * _x + 3 * _y) % 5)
CHI_1 = [((i % 5 + 1) % 5) + 5 * (i // 5) for i in range(LANES)]
CHI_2 = [((i % 5 + 2) % 5) + 5 * (i // 5) for i in range(LANES)]


def keccak_f1600(state):
    """Apply the 24 rounds of KECCAK-f[1600] to a list of 25 lane integers; return the result."""
    a = list(state)
    rho = RHO_OFFSETS
    dest = PI_DEST
    for rc in ROUND_CONSTANTS:
        # theta
        c = [a[x] ^ a[x + 5] ^ a[x + 10] ^ a[x + 15] ^ a[x + 20] for x in range(5)]
        d = [c[(x - 1) % 5] ^ (((c[(x + 1) % 5] << 1) | (c[(x + 1) % 5] >> 63)) & LANE_MASK)
             for x in range(5)]
        # rho and pi
        b = [0] * LANES
        for i in range(LANES):
            v = a[i] ^ d[i % 5]
            r = rho[i]
            b[dest[i]] = ((v << r) | (v >> (64 - r))) & LANE_MASK if r else v
        # chi
        a = [b[i] ^ ((~b[CHI_1[i]]) & b[CHI_2[i]]) for i in range(LANES)]
        # iota
        a[0] ^= rc
    return a


class KeccakSponge:
    """KECCAK[c] sponge with a domain suffix (FIPS 202 section 4, pad10*1 of section 5.1)."""

    def __init__(self, rate_bytes, suffix):
        if rate_bytes <= 0 or rate_bytes % 8 or rate_bytes >= 200:
            raise ValueError(f"rate of {rate_bytes} bytes is not a whole number of lanes")
        self.rate = rate_bytes
        self.suffix = suffix
        self.state = [0] * LANES
        self.buf = bytearray()
        self.squeezing = False
        self.out = bytearray()
        self.permutations = 0

    def _absorb_block(self, block):
        for i in range(self.rate // 8):
            self.state[i] ^= int.from_bytes(block[8 * i:8 * i + 8], "little")
        self.state = keccak_f1600(self.state)
        self.permutations += 1

    def absorb(self, data):
        if self.squeezing:
            raise RuntimeError("absorb after squeeze")
        self.buf += data
        while len(self.buf) >= self.rate:
            self._absorb_block(self.buf[:self.rate])
            del self.buf[:self.rate]
        return self

    def _finish(self):
        block = bytearray(self.buf) + bytes(self.rate - len(self.buf))
        block[len(self.buf)] ^= self.suffix
        block[self.rate - 1] ^= 0x80
        self._absorb_block(block)
        self.buf = bytearray()
        self.squeezing = True
        self._take_rate()

    def _take_rate(self):
        self.out += b"".join(self.state[i].to_bytes(8, "little") for i in range(self.rate // 8))

    def squeeze(self, nbytes):
        if not self.squeezing:
            self._finish()
        while len(self.out) < nbytes:
            self.state = keccak_f1600(self.state)
            self.permutations += 1
            self._take_rate()
        result = bytes(self.out[:nbytes])
        del self.out[:nbytes]
        return result


def rate_bytes(capacity_bits):
    """Rate in bytes of KECCAK[c] for capacity c (b = 1600)."""
    return (1600 - capacity_bits) // 8


def sha3(data, digest_bits):
    """SHA3-224/256/384/512 (FIPS 202 section 6.1)."""
    return KeccakSponge(rate_bytes(2 * digest_bits), SUFFIX_SHA3).absorb(data).squeeze(
        digest_bits // 8)


def shake(data, strength, nbytes):
    """SHAKE128 or SHAKE256 (FIPS 202 section 6.2) with nbytes of output."""
    return KeccakSponge(rate_bytes(2 * strength), SUFFIX_SHAKE).absorb(data).squeeze(nbytes)


# ------------------------------------------------------------------------------------------
# SP 800-185 section 2.3
# ------------------------------------------------------------------------------------------
def left_encode(x):
    """left_encode(x): the byte count n, then x in n bytes, most significant first."""
    if x < 0 or x >= 1 << 2040:
        raise ValueError("left_encode argument out of range")
    n = max(1, (x.bit_length() + 7) // 8)
    return bytes([n]) + x.to_bytes(n, "big")


def right_encode(x):
    """right_encode(x): x in n bytes, most significant first, then the byte count n."""
    if x < 0 or x >= 1 << 2040:
        raise ValueError("right_encode argument out of range")
    n = max(1, (x.bit_length() + 7) // 8)
    return x.to_bytes(n, "big") + bytes([n])


def encode_string(s):
    """encode_string(S) = left_encode(len(S) in bits) || S, for a byte string S."""
    return left_encode(8 * len(s)) + bytes(s)


def bytepad(x, w):
    """bytepad(X, w) = left_encode(w) || X, zero-padded to a multiple of w bytes."""
    z = left_encode(w) + bytes(x)
    if len(z) % w:
        z += bytes(w - len(z) % w)
    return z


def cshake(data, strength, nbytes, name=b"", custom=b""):
    """cSHAKE128/256(X, L, N, S) (SP 800-185 section 3.3); L = 8 * nbytes."""
    if not name and not custom:
        return shake(data, strength, nbytes)
    rate = rate_bytes(2 * strength)
    sponge = KeccakSponge(rate, SUFFIX_CSHAKE)
    sponge.absorb(bytepad(encode_string(name) + encode_string(custom), rate))
    return sponge.absorb(data).squeeze(nbytes)


def kmac(key, data, strength, nbytes, custom=b"", xof=False, name=b"KMAC"):
    """KMAC128/256 or KMACXOF128/256 (SP 800-185 sections 4.3 and 4.3.1).

    `name` is the cSHAKE function name; the standard fixes it to "KMAC".
    """
    rate = rate_bytes(2 * strength)
    new_x = bytepad(encode_string(key), rate) + bytes(data)
    new_x += right_encode(0 if xof else 8 * nbytes)
    return cshake(new_x, strength, nbytes, name, custom)
