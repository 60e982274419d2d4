"""Self-checks of the engine reference model against independent implementations.

The plain-Python sponge (hce_keccak) is compared with hashlib's SHA-3 and SHAKE, with
pycryptodome's cSHAKE and KMAC and with the openssl command line's KMAC; the HMAC path is
compared with the standard library's hmac module; the encodings are compared with the text of
the shared RTL package. Run: .venv/bin/python -m pytest -q dv/model
"""

import hashlib
import hmac
import random
import re
import shutil
import subprocess
from pathlib import Path

import pytest
from Crypto.Hash import KMAC128, KMAC256, cSHAKE128, cSHAKE256

from model import hce_hash_model as m
from model import hce_keccak as k

ROOT = Path(__file__).resolve().parents[2]
RNG = random.Random(20261218)


def _rand(n):
    return bytes(RNG.getrandbits(8) for _ in range(n))


def _boundary_lengths(block):
    lens = set(range(0, 10))
    for b in (block, 2 * block):
        lens.update(range(b - 9, b + 10))
    return sorted(lens)


# ------------------------------------------------------------------------------------------
# Encodings against the shared package
# ------------------------------------------------------------------------------------------
def _pkg_enum(name):
    text = (ROOT / "rtl" / "pkg" / "hce_pkg.sv").read_text()
    body = re.search(r"typedef enum logic \[7:0\] \{(.*?)\}\s*" + name + ";", text, re.S)
    assert body, f"{name} not found in hce_pkg.sv"
    return {key: int(val, 16) for key, val in re.findall(r"(\w+)\s*=\s*8'h([0-9a-fA-F]+)",
                                                         body.group(1))}


@pytest.mark.parametrize("enum", ["opcode_e", "mode_e", "status_e"])
def test_encodings_match_package(enum):
    pkg = _pkg_enum(enum)
    names = [n for n in dir(m) if n.startswith(("OP_", "MODE_", "ST_"))
             and isinstance(getattr(m, n), int)]
    checked = 0
    for n in names:
        if n in pkg:
            assert getattr(m, n) == pkg[n], n
            checked += 1
    assert checked >= 5


def test_mode_sizes_match_package():
    """mode_block_bytes and mode_digest_bytes of the package, read from its case items."""
    text = (ROOT / "rtl" / "pkg" / "hce_pkg.sv").read_text()
    for func, model in (("mode_block_bytes", m.block_bytes), ("mode_digest_bytes",
                                                               m.digest_bytes)):
        body = re.search(r"function automatic logic \[7:0\] " + func + r"\(.*?endfunction",
                         text, re.S).group(0)
        default = None
        listed = {}
        for labels, val in re.findall(r"^\s*([\w, ]+):\s*return 8'd(\d+);", body, re.M):
            for label in labels.split(","):
                label = label.strip()
                if label == "default":
                    default = int(val)
                else:
                    listed[getattr(m, label)] = int(val)
        for mode in m.VALID_MODES:
            assert model(mode) == listed.get(mode, default), (func, m.MODE_NAMES[mode])


# ------------------------------------------------------------------------------------------
# Keccak sponge against hashlib
# ------------------------------------------------------------------------------------------
@pytest.mark.parametrize("bits", [224, 256, 384, 512])
def test_keccak_sha3_matches_hashlib(bits):
    rate = k.rate_bytes(2 * bits)
    for n in _boundary_lengths(rate) + [RNG.randrange(3 * rate, 1000)]:
        msg = _rand(n)
        assert k.sha3(msg, bits) == hashlib.new(f"sha3_{bits}", msg).digest(), n


@pytest.mark.parametrize("strength", [128, 256])
def test_keccak_shake_matches_hashlib(strength):
    rate = k.rate_bytes(2 * strength)
    ref = hashlib.shake_128 if strength == 128 else hashlib.shake_256
    for n in _boundary_lengths(rate):
        msg = _rand(n)
        out = RNG.choice([1, 7, rate - 1, rate, rate + 1, 3 * rate + 5])
        assert k.shake(msg, strength, out) == ref(msg).digest(out), (n, out)


def test_sp800_185_encodings():
    # SP 800-185 section 2.3.1: left_encode(0) = 01 00, right_encode(0) = 00 01.
    assert k.left_encode(0) == b"\x01\x00"
    assert k.right_encode(0) == b"\x00\x01"
    assert k.left_encode(168) == b"\x01\xa8"
    assert k.left_encode(65536) == b"\x03\x01\x00\x00"
    assert k.right_encode(256) == b"\x01\x00\x02"
    assert k.encode_string(b"") == b"\x01\x00"
    assert k.encode_string(b"KMAC") == b"\x01\x20KMAC"
    assert len(k.bytepad(b"\x01\x00", 168)) == 168
    assert len(k.bytepad(bytes(167), 168)) == 336


# ------------------------------------------------------------------------------------------
# cSHAKE and KMAC against pycryptodome and openssl
# ------------------------------------------------------------------------------------------
@pytest.mark.parametrize("strength", [128, 256])
def test_cshake_matches_pycryptodome(strength):
    lib = cSHAKE128 if strength == 128 else cSHAKE256
    rate = k.rate_bytes(2 * strength)
    for _ in range(12):
        msg = _rand(RNG.randrange(0, 3 * rate))
        name = _rand(RNG.choice([0, 1, 4, 20, 200]))
        cust = _rand(RNG.choice([0, 1, 9, 63, 170]))
        out = RNG.randrange(1, 3 * rate)
        ref = lib._new(msg, cust, name).read(out)
        assert k.cshake(msg, strength, out, name, cust) == ref
        assert m.hash_bytes(m.MODE_CSHAKE128 if strength == 128 else m.MODE_CSHAKE256, msg,
                            out, name, cust) == ref


@pytest.mark.parametrize("strength", [128, 256])
def test_kmac_matches_pycryptodome(strength):
    lib = KMAC128 if strength == 128 else KMAC256
    for _ in range(12):
        key = _rand(RNG.randrange(16 if strength == 128 else 32, 65))
        msg = _rand(RNG.randrange(0, 600))
        cust = _rand(RNG.choice([0, 3, 40]))
        out = RNG.randrange(8, 200)
        h = lib.new(key=key, mac_len=out, custom=cust)
        h.update(msg)
        assert k.kmac(key, msg, strength, out, cust) == h.digest()


def _openssl_kmac(tmp_path, strength, key, msg, cust, out, xof):
    if shutil.which("openssl") is None:
        pytest.fail("openssl command line not found")
    path = tmp_path / "msg.bin"
    path.write_bytes(msg)
    cmd = ["openssl", "mac", "-macopt", "hexkey:" + key.hex(), "-macopt", f"size:{out}"]
    if cust:
        cmd += ["-macopt", "hexcustom:" + cust.hex()]
    if xof:
        cmd += ["-macopt", "xof:1"]
    cmd += ["-in", str(path), f"KMAC{strength}"]
    res = subprocess.run(cmd, capture_output=True, text=True, check=True)
    return bytes.fromhex(res.stdout.strip())


@pytest.mark.parametrize("strength", [128, 256])
@pytest.mark.parametrize("xof", [False, True])
def test_kmac_matches_openssl(tmp_path, strength, xof):
    mode = {(128, False): m.MODE_KMAC128, (256, False): m.MODE_KMAC256,
            (128, True): m.MODE_KMACXOF128, (256, True): m.MODE_KMACXOF256}[(strength, xof)]
    cases = [(4, 0, 1), (4, 1, 7), (15, 136, 8), (64, 167, 300), (5, 168, 2)]
    cases += [(RNG.randrange(4, 65), RNG.randrange(0, 700), RNG.randrange(1, 400))
              for _ in range(4)]
    for klen, mlen, out in cases:
        key, msg, cust = _rand(klen), _rand(mlen), _rand(RNG.choice([0, 5, 33]))
        ref = _openssl_kmac(tmp_path, strength, key, msg, cust, out, xof)
        assert k.kmac(key, msg, strength, out, cust, xof) == ref, (klen, mlen, out)
        res = m.engine_job(m.OP_MAC, mode, msg, out, key, name=b"KMAC", custom=cust)
        assert res.status == m.ST_OK and res.data == ref


def test_kmac_short_key_is_cshake_of_bytepad():
    """Keys under 4 bytes have no library reference: check the SP 800-185 construction."""
    for klen in range(0, 4):
        key = _rand(klen)
        msg = _rand(50)
        new_x = k.bytepad(k.encode_string(key), 168) + msg + k.right_encode(256)
        ref = cSHAKE128._new(new_x, b"", b"KMAC").read(32)
        assert m.kmac_bytes(m.MODE_KMAC128, key, msg, 32) == ref


# ------------------------------------------------------------------------------------------
# HMAC and the job rules
# ------------------------------------------------------------------------------------------
@pytest.mark.parametrize("mode", m.SHA2_MODES)
def test_hmac_matches_stdlib(mode):
    name = {m.MODE_SHA224: "sha224", m.MODE_SHA256: "sha256", m.MODE_SHA384: "sha384",
            m.MODE_SHA512: "sha512", m.MODE_SHA512_224: "sha512_224",
            m.MODE_SHA512_256: "sha512_256"}[mode]
    for klen in (0, 1, 31, 63, 64, RNG.randrange(0, 65)):
        key = _rand(klen)
        msg = _rand(RNG.randrange(0, 300))
        ref = hmac.new(key, msg, lambda d=b"": hashlib.new(name, d)).digest()
        assert m.hmac_bytes(mode, key, msg, len(ref)) == ref
        res = m.engine_job(m.OP_MAC, mode, msg, 0, key)
        assert res.data == ref and res.status == m.ST_OK


def test_job_rules():
    msg = b"abc"
    assert m.engine_job(m.OP_HASH, m.MODE_SHA256, msg).data == hashlib.sha256(msg).digest()
    assert m.engine_job(m.OP_HASH, m.MODE_SHA256, msg, 5).data == hashlib.sha256(msg).digest()[:5]
    assert m.engine_job(m.OP_HASH, m.MODE_SHAKE128, msg).data == hashlib.shake_128(msg).digest(32)
    assert m.engine_job(m.OP_HASH, m.MODE_SHAKE256, msg).data == hashlib.shake_256(msg).digest(64)
    assert m.engine_job(m.OP_HASH, m.MODE_CSHAKE256, msg, 700).data == \
        hashlib.shake_256(msg).digest(700)
    assert m.engine_job(m.OP_HASH, m.MODE_SHA3_256, msg, 33).status == m.ST_BAD_LENGTH
    assert m.engine_job(m.OP_CHAIN, m.MODE_SHA256, msg).status == m.ST_BAD_OPCODE
    res = m.engine_job(m.OP_MAC, m.MODE_SHA256, msg, 0, b"k", key_status=m.ST_KEY_EMPTY)
    assert res.status == m.ST_KEY_EMPTY and res.data == b""
    assert m.sha2_block_count(m.MODE_SHA256, 55) == 1
    assert m.sha2_block_count(m.MODE_SHA256, 56) == 2
    assert m.sha2_block_count(m.MODE_SHA512, 111) == 1
    assert m.sha2_block_count(m.MODE_SHA512, 112) == 2
