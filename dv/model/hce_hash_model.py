"""Reference model of one Abacus-HCE engine job: expected output bytes and completion status.

One job lane of the engine (the engine interface of the architecture specification) is an
opcode, a mode, an optional key from the key store, the customization strings N and S, a
message and an output length. The model returns the bytes the engine must send on its output
stream and the status it must report. Expected values come from independent libraries where
they apply (hashlib for SHA-2, SHA-3 and SHAKE; cryptography for HMAC, FIPS 198-1;
pycryptodome for cSHAKE and for KMAC where it takes the key and tag length; the openssl
command line for KMAC and KMACXOF with keys of 4 bytes or more) and from the plain-Python
sponge in hce_keccak otherwise (KMAC keys under 4 bytes; NIST SP 800-185 sections 3 and 4).

The encodings below mirror the shared package of the RTL; dv/model/test_model.py checks them
against its text.
"""

from dataclasses import dataclass
import hashlib
import shutil
import subprocess

from cryptography.hazmat.primitives import hashes as _hashes
from cryptography.hazmat.primitives import hmac as _hmac
from Crypto.Hash import KMAC128 as _KMAC128
from Crypto.Hash import KMAC256 as _KMAC256
from Crypto.Hash import cSHAKE128 as _cSHAKE128
from Crypto.Hash import cSHAKE256 as _cSHAKE256

try:  # imported as part of the dv.model package or with dv/model on the path
    from . import hce_keccak as keccak
except ImportError:  # pragma: no cover
    import hce_keccak as keccak

# ------------------------------------------------------------------------------------------
# Encodings of the shared package (opcode_e, mode_e, status_e)
# ------------------------------------------------------------------------------------------
OP_NOP = 0x00
OP_HASH = 0x01
OP_MAC = 0x02
OP_CHAIN = 0x03
OP_TREE = 0x04
OP_INIT = 0x05
OP_UPDATE = 0x06
OP_FINAL = 0x07
OP_SQUEEZE = 0x08

MODE_SHA224 = 0x00
MODE_SHA256 = 0x01
MODE_SHA384 = 0x02
MODE_SHA512 = 0x03
MODE_SHA512_224 = 0x04
MODE_SHA512_256 = 0x05
MODE_SHA3_224 = 0x08
MODE_SHA3_256 = 0x09
MODE_SHA3_384 = 0x0A
MODE_SHA3_512 = 0x0B
MODE_SHAKE128 = 0x0C
MODE_SHAKE256 = 0x0D
MODE_CSHAKE128 = 0x0E
MODE_CSHAKE256 = 0x0F
MODE_KMAC128 = 0x10
MODE_KMAC256 = 0x11
MODE_KMACXOF128 = 0x12
MODE_KMACXOF256 = 0x13

ST_OK = 0x00
ST_RD_SLVERR = 0x03
ST_RD_DECERR = 0x04
ST_ECC_KEY = 0x13
ST_STATE_PARITY = 0x18
ST_KEY_POLICY = 0x20
ST_KEY_ZEROIZED = 0x21
ST_KEY_EMPTY = 0x22
ST_BAD_OPCODE = 0x30
ST_BAD_MODE = 0x31
ST_BAD_LENGTH = 0x32
ST_ABORTED = 0x3F

MODE_NAMES = {
    MODE_SHA224: "SHA-224", MODE_SHA256: "SHA-256", MODE_SHA384: "SHA-384",
    MODE_SHA512: "SHA-512", MODE_SHA512_224: "SHA-512/224", MODE_SHA512_256: "SHA-512/256",
    MODE_SHA3_224: "SHA3-224", MODE_SHA3_256: "SHA3-256", MODE_SHA3_384: "SHA3-384",
    MODE_SHA3_512: "SHA3-512", MODE_SHAKE128: "SHAKE128", MODE_SHAKE256: "SHAKE256",
    MODE_CSHAKE128: "cSHAKE128", MODE_CSHAKE256: "cSHAKE256", MODE_KMAC128: "KMAC128",
    MODE_KMAC256: "KMAC256", MODE_KMACXOF128: "KMACXOF128", MODE_KMACXOF256: "KMACXOF256",
}

SHA2_MODES = (MODE_SHA224, MODE_SHA256, MODE_SHA384, MODE_SHA512, MODE_SHA512_224,
              MODE_SHA512_256)
SHA3_MODES = (MODE_SHA3_224, MODE_SHA3_256, MODE_SHA3_384, MODE_SHA3_512)
SHAKE_MODES = (MODE_SHAKE128, MODE_SHAKE256)
CSHAKE_MODES = (MODE_CSHAKE128, MODE_CSHAKE256)
KMAC_MODES = (MODE_KMAC128, MODE_KMAC256, MODE_KMACXOF128, MODE_KMACXOF256)
XOF_MODES = SHAKE_MODES + CSHAKE_MODES + (MODE_KMACXOF128, MODE_KMACXOF256)
CUST_MODES = CSHAKE_MODES + KMAC_MODES
VALID_MODES = SHA2_MODES + SHA3_MODES + SHAKE_MODES + CUST_MODES
# The twelve fixed-output modes: SHAKE128 and SHAKE256 at their default output length.
FIXED_OUTPUT_MODES = SHA2_MODES + SHA3_MODES + SHAKE_MODES

_BLOCK_BYTES = {
    MODE_SHA224: 64, MODE_SHA256: 64,
    MODE_SHA384: 128, MODE_SHA512: 128, MODE_SHA512_224: 128, MODE_SHA512_256: 128,
    MODE_SHA3_224: 144, MODE_SHA3_256: 136, MODE_SHA3_384: 104, MODE_SHA3_512: 72,
}
_DIGEST_BYTES = {
    MODE_SHA224: 28, MODE_SHA512_224: 28, MODE_SHA3_224: 28,
    MODE_SHA256: 32, MODE_SHA512_256: 32, MODE_SHA3_256: 32,
    MODE_SHA384: 48, MODE_SHA3_384: 48,
    MODE_SHA512: 64, MODE_SHA3_512: 64,
}
HASHLIB_NAMES = {
    MODE_SHA224: "sha224", MODE_SHA256: "sha256", MODE_SHA384: "sha384",
    MODE_SHA512: "sha512", MODE_SHA512_224: "sha512_224", MODE_SHA512_256: "sha512_256",
    MODE_SHA3_224: "sha3_224", MODE_SHA3_256: "sha3_256", MODE_SHA3_384: "sha3_384",
    MODE_SHA3_512: "sha3_512",
}
_CRYPTOGRAPHY_HASHES = {
    MODE_SHA224: _hashes.SHA224, MODE_SHA256: _hashes.SHA256, MODE_SHA384: _hashes.SHA384,
    MODE_SHA512: _hashes.SHA512, MODE_SHA512_224: _hashes.SHA512_224,
    MODE_SHA512_256: _hashes.SHA512_256,
}
# Size in bytes of the SHA-2 message length field appended by the padding (FIPS 180-4 5.1).
_LENGTH_FIELD_BYTES = {m: (8 if _BLOCK_BYTES[m] == 64 else 16) for m in SHA2_MODES}


def mode_strength(mode):
    """Security strength of a Keccak XOF mode family: 128 or 256."""
    return 128 if mode in (MODE_SHAKE128, MODE_CSHAKE128, MODE_KMAC128, MODE_KMACXOF128) \
        else 256


def block_bytes(mode):
    """Block size (SHA-2) or rate (Keccak) in bytes, as hce_pkg::mode_block_bytes."""
    if mode in _BLOCK_BYTES:
        return _BLOCK_BYTES[mode]
    return 168 if mode_strength(mode) == 128 else 136


def digest_bytes(mode):
    """Digest size, or the default output length of an XOF, as hce_pkg::mode_digest_bytes."""
    if mode in _DIGEST_BYTES:
        return _DIGEST_BYTES[mode]
    return 32 if mode_strength(mode) == 128 else 64


def is_sha2(mode):
    return mode in SHA2_MODES


def is_xof(mode):
    return mode in XOF_MODES


def has_cust(mode):
    return mode in CUST_MODES


def sha2_block_count(mode, msg_len):
    """Compression function calls of a SHA-2 hash of msg_len bytes (FIPS 180-4 section 5.1)."""
    b = _BLOCK_BYTES[mode]
    return (msg_len + 1 + _LENGTH_FIELD_BYTES[mode] + b - 1) // b


def sha2_length_field_bytes(mode):
    return _LENGTH_FIELD_BYTES[mode]


# ------------------------------------------------------------------------------------------
# The algorithms
# ------------------------------------------------------------------------------------------
def hash_bytes(mode, msg, nbytes, name=b"", custom=b""):
    """Unkeyed output of `mode` over `msg`: nbytes from the start of the digest or XOF."""
    msg = bytes(msg)
    if mode in HASHLIB_NAMES:
        return hashlib.new(HASHLIB_NAMES[mode], msg).digest()[:nbytes]
    strength = mode_strength(mode)
    if mode in SHAKE_MODES or (mode in CSHAKE_MODES and not name and not custom):
        # SP 800-185 section 3.3: cSHAKE with empty N and S is SHAKE.
        h = hashlib.shake_128(msg) if strength == 128 else hashlib.shake_256(msg)
        return h.digest(nbytes)
    if mode in CSHAKE_MODES:
        # pycryptodome's cSHAKE takes the function name N only through its module-level
        # constructor _new(data, custom, function); its public new() fixes N to empty.
        lib = _cSHAKE128 if strength == 128 else _cSHAKE256
        return lib._new(msg, bytes(custom), bytes(name)).read(nbytes)
    raise ValueError(f"mode {mode:#x} is not an unkeyed mode")


def hmac_bytes(mode, key, msg, nbytes):
    """HMAC-SHA2 (FIPS 198-1) of msg under key, truncated to nbytes."""
    h = _hmac.HMAC(bytes(key), _CRYPTOGRAPHY_HASHES[mode]())
    h.update(bytes(msg))
    return h.finalize()[:nbytes]


# Limits of the openssl command line's KMAC (OpenSSL 3): key and customization string bytes.
OPENSSL_KMAC_MIN_KEY = 4
OPENSSL_KMAC_MAX_KEY = 512
OPENSSL_KMAC_MAX_CUSTOM = 512


def openssl_kmac(strength, key, msg, nbytes, custom=b"", xof=False):
    """KMAC128/256 or KMACXOF128/256 from `openssl mac` (keys of 4 bytes or more)."""
    if shutil.which("openssl") is None:
        raise RuntimeError("the openssl command line is needed for KMAC expected values")
    cmd = ["openssl", "mac", "-macopt", "hexkey:" + bytes(key).hex(), "-macopt",
           f"size:{nbytes}"]
    if custom:
        cmd += ["-macopt", "hexcustom:" + bytes(custom).hex()]
    if xof:
        cmd += ["-macopt", "xof:1"]
    cmd.append(f"KMAC{strength}")
    res = subprocess.run(cmd, input=bytes(msg), capture_output=True, check=True)
    return bytes.fromhex(res.stdout.decode("ascii").strip())


def kmac_bytes(mode, key, msg, nbytes, name=b"KMAC", custom=b""):
    """KMAC128/256 or KMACXOF128/256 (SP 800-185 section 4.3) with nbytes of output.

    `name` is the function name carried on the stream as N; the standard's value is "KMAC".
    pycryptodome where it takes the key and tag length (KMAC, keys of 16 or 32 bytes and
    more, tags of 8 bytes and more); otherwise the openssl command line (keys of 4 bytes and
    more, any tag, KMACXOF); otherwise (shorter keys, another N) the plain-Python sponge.
    """
    strength = mode_strength(mode)
    xof = mode in (MODE_KMACXOF128, MODE_KMACXOF256)
    key, msg, custom = bytes(key), bytes(msg), bytes(custom)
    min_key = 16 if strength == 128 else 32  # pycryptodome's key length floor
    standard = bytes(name) == b"KMAC"
    if standard and not xof and len(key) >= min_key and nbytes >= 8:
        lib = _KMAC128 if strength == 128 else _KMAC256
        h = lib.new(key=key, mac_len=nbytes, custom=custom)
        h.update(msg)
        return h.digest()
    if standard and OPENSSL_KMAC_MIN_KEY <= len(key) <= OPENSSL_KMAC_MAX_KEY and \
            len(custom) <= OPENSSL_KMAC_MAX_CUSTOM and nbytes >= 1:
        return openssl_kmac(strength, key, msg, nbytes, custom, xof)
    return keccak.kmac(key, msg, strength, nbytes, custom, xof, bytes(name))


@dataclass
class JobResult:
    """What one engine job lane must produce: output bytes and completion status."""
    data: bytes
    status: int

    @property
    def out_bytes(self):
        return len(self.data)


def engine_job(opcode, mode, msg, out_len=0, key=b"", key_status=ST_OK, name=b"",
               custom=b""):
    """Expected output bytes and status of one engine job lane (engine interface rules).

    opcode/mode: opcode_e and mode_e values. msg: message bytes. out_len: output bytes, 0 for
    the mode's digest size. key/key_status: the key store response for an OP_MAC job.
    name/custom: N and S for cSHAKE, KMAC and KMACXOF (the stream carries N, S, message).
    Failures that the testbench injects (poison, abort, zeroize) are not modelled here: their
    statuses are fixed constants with no output.
    """
    if opcode not in (OP_HASH, OP_MAC):
        return JobResult(b"", ST_BAD_OPCODE)
    if mode not in VALID_MODES:
        return JobResult(b"", ST_BAD_MODE)
    if opcode == OP_HASH and mode in KMAC_MODES:
        return JobResult(b"", ST_BAD_MODE)
    if opcode == OP_MAC and not (is_sha2(mode) or mode in KMAC_MODES):
        return JobResult(b"", ST_BAD_MODE)
    nbytes = out_len if out_len else digest_bytes(mode)
    # SHA-2 and SHA-3 truncate; KMAC takes any L (SP 800-185 section 4.3), like the XOFs.
    if mode in SHA2_MODES + SHA3_MODES and nbytes > digest_bytes(mode):
        return JobResult(b"", ST_BAD_LENGTH)
    if opcode == OP_MAC and key_status != ST_OK:
        return JobResult(b"", key_status)
    if opcode == OP_HASH:
        return JobResult(hash_bytes(mode, msg, nbytes, name, custom), ST_OK)
    if is_sha2(mode):
        return JobResult(hmac_bytes(mode, key, msg, nbytes), ST_OK)
    return JobResult(kmac_bytes(mode, key, msg, nbytes, name, custom), ST_OK)
