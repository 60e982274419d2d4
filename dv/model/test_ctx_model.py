"""Checks of the multi-part session model (hce_ctx_model) against one-shot results.

Every expected digest, MAC and XOF output here is computed in one shot by an independent
implementation: hashlib (SHA-2, SHA-3, SHAKE), pycryptodome (cSHAKE, KMAC), cryptography
(HMAC, FIPS 198-1) and the openssl command line (KMACXOF); the model must reach the same bytes
through its slot words with random chunkings (0-byte parts, 1-byte parts, part edges at every
position within a block, parts of several KiB). The statuses and slot effects are checked
against the programming model's "Multi-part sessions" section, the slot format against the
shared package and the context store document. Random cases use the seed in HCE_SEED (default
below) and print it. Run: .venv/bin/python -m pytest -q dv/model
"""

import hashlib
import re
import shutil
import subprocess
from pathlib import Path

import pytest
from Crypto.Hash import KMAC128, KMAC256, cSHAKE128, cSHAKE256
from cryptography.hazmat.primitives import hashes, hmac

from model import hce_ctx_model as cm
from model import hce_queue_model as qm

ROOT = Path(__file__).resolve().parents[2]
SEED = 20261220  # default; HCE_SEED overrides it (dv/model/conftest.py)
WATCHDOG_SECONDS = 60
DC = qm.CFG_DATACENTER_ROT
SB = qm.CFG_SECURE_BOOT

HASHLIB = {cm.hm.MODE_SHA224: "sha224", cm.hm.MODE_SHA256: "sha256",
           cm.hm.MODE_SHA384: "sha384", cm.hm.MODE_SHA512: "sha512",
           cm.hm.MODE_SHA512_224: "sha512_224", cm.hm.MODE_SHA512_256: "sha512_256",
           cm.hm.MODE_SHA3_224: "sha3_224", cm.hm.MODE_SHA3_256: "sha3_256",
           cm.hm.MODE_SHA3_384: "sha3_384", cm.hm.MODE_SHA3_512: "sha3_512"}
CRYPTOGRAPHY = {cm.hm.MODE_SHA224: hashes.SHA224, cm.hm.MODE_SHA256: hashes.SHA256,
                cm.hm.MODE_SHA384: hashes.SHA384, cm.hm.MODE_SHA512: hashes.SHA512,
                cm.hm.MODE_SHA512_224: hashes.SHA512_224,
                cm.hm.MODE_SHA512_256: hashes.SHA512_256}
SHAKE128, SHAKE256 = cm.hm.MODE_SHAKE128, cm.hm.MODE_SHAKE256
CSHAKE128, CSHAKE256 = cm.hm.MODE_CSHAKE128, cm.hm.MODE_CSHAKE256
KMAC128_M, KMAC256_M = cm.hm.MODE_KMAC128, cm.hm.MODE_KMAC256
KMACXOF128, KMACXOF256 = cm.hm.MODE_KMACXOF128, cm.hm.MODE_KMACXOF256
SHA256 = cm.hm.MODE_SHA256
# Session kinds: (mode, hmac). HMAC is a SHA-2 mode with FLAG_HMAC.
KINDS = [(m, False) for m in cm.VALID_MODES] + [(m, True) for m in cm.SHA2_MODES]


# The shared fixtures of dv/model/conftest.py: watchdog (every test) and rng.
pytestmark = pytest.mark.usefixtures("watchdog")


def _kind_name(kind):
    mode, is_hmac = kind
    return ("HMAC-" if is_hmac else "") + cm.hm.MODE_NAMES[mode]


# ------------------------------------------------------------------------------------------
# One-shot references (independent of the model)
# ------------------------------------------------------------------------------------------
def _openssl_kmacxof(strength, key, msg, nbytes, custom):
    if shutil.which("openssl") is None:
        pytest.fail("the openssl command line is needed for KMACXOF expected values")
    cmd = ["openssl", "mac", "-macopt", "hexkey:" + key.hex(), "-macopt", f"size:{nbytes}",
           "-macopt", "xof:1"]
    if custom:
        cmd += ["-macopt", "hexcustom:" + custom.hex()]
    cmd.append(f"KMAC{strength}")
    out = subprocess.run(cmd, input=msg, capture_output=True, check=True)
    return bytes.fromhex(out.stdout.decode().strip())


def reference(kind, msg, nbytes, key=b"", name=b"", custom=b""):
    """nbytes of the one-shot output of the session kind over msg."""
    mode, is_hmac = kind
    if is_hmac:
        h = hmac.HMAC(key, CRYPTOGRAPHY[mode]())
        h.update(msg)
        return h.finalize()[:nbytes]
    if mode in HASHLIB:
        return hashlib.new(HASHLIB[mode], msg).digest()[:nbytes]
    if mode == SHAKE128 or (mode == CSHAKE128 and not name and not custom):
        return hashlib.shake_128(msg).digest(nbytes)
    if mode == SHAKE256 or (mode == CSHAKE256 and not name and not custom):
        return hashlib.shake_256(msg).digest(nbytes)
    if mode in (CSHAKE128, CSHAKE256):
        lib = cSHAKE128 if mode == CSHAKE128 else cSHAKE256
        return lib._new(msg, custom, name).read(nbytes)   # the module's form that takes N
    if mode in (KMAC128_M, KMAC256_M):
        lib = KMAC128 if mode == KMAC128_M else KMAC256
        h = lib.new(key=key, mac_len=nbytes, custom=custom)
        h.update(msg)
        return h.digest()
    strength = 128 if mode == KMACXOF128 else 256
    return _openssl_kmacxof(strength, key, msg, nbytes, custom)


def _key_for(kind, rng):
    mode, is_hmac = kind
    if is_hmac:
        return bytes(rng.getrandbits(8) for _ in range(rng.randint(0, 64)))
    if mode in (KMAC128_M, KMAC256_M):
        # pycryptodome's KMAC takes keys of 16 (KMAC128) or 32 (KMAC256) bytes and more.
        return bytes(rng.getrandbits(8) for _ in range(rng.randint(32, 64)))
    if mode in (KMACXOF128, KMACXOF256):
        return bytes(rng.getrandbits(8) for _ in range(rng.randint(4, 64)))  # openssl: >= 4
    return b""


# ------------------------------------------------------------------------------------------
# Descriptors and a session driver
# ------------------------------------------------------------------------------------------
def desc(op, mode, slot, src_len=0, out_len=0, flags=0, key=0, n_len=0, s_len=0):
    return qm.HceDescriptor(opcode=op, mode=mode, flags=flags, key_slot=key, ctx_slot=slot,
                            src_len=src_len, out_len=out_len, n_len=n_len, s_len=s_len)


def chunking(rng, total, block):
    """Random part sizes summing to total: 0 and 1 bytes, edges at every block position,
    and parts of several KiB."""
    parts, left = [], total
    while left:
        pick = rng.random()
        if pick < 0.15:
            n = 0
        elif pick < 0.3:
            n = 1
        elif pick < 0.75:
            n = rng.randint(1, 2 * block)
        else:
            n = rng.randint(block, 5000)
        n = min(n, left)
        parts.append(n)
        left -= n
    parts.insert(rng.randint(0, len(parts)), 0)
    if len(parts) < 2:
        parts.append(0)              # an OP_INIT and an OP_FINAL at least
    return parts


class Session:
    """Software's view of one session: its descriptors, its message, its expected output."""

    def __init__(self, model, slot, kind, key_slot, rng, msg_len, out_len=0, name=b"",
                 custom=b"", key=b""):
        self.model, self.slot, self.kind = model, slot, kind
        self.mode, self.is_hmac = kind
        self.key_slot, self.key = key_slot, key
        self.name, self.custom = name, custom
        self.msg = bytes(rng.getrandbits(8) for _ in range(msg_len))
        self.parts = chunking(rng, msg_len, cm.block_bytes(self.mode))
        self.out_len = out_len
        self.sent = 0
        self.started = False

    def init_desc(self, n):
        keyed = self.mode in cm.KMAC_MODES or self.is_hmac
        flags = (1 << cm.FLAG_HMAC) if self.is_hmac else 0
        cust = self.mode in cm.CUST_MODES
        return desc(cm.OP_INIT, self.mode, self.slot, n, flags=flags,
                    key=self.key_slot if keyed else 0,
                    n_len=len(self.name) if cust else 0, s_len=len(self.custom) if cust else 0)

    def step(self):
        """Run the next part; returns (done, PartResult)."""
        n = self.parts.pop(0)
        data = self.msg[self.sent:self.sent + n]
        if not self.started:
            self.started = True
            res = self.model.run(self.init_desc(n), data, cust=self.name + self.custom)
        elif self.parts:
            res = self.model.run(desc(cm.OP_UPDATE, self.mode, self.slot, n), data)
        else:
            res = self.model.run(desc(cm.OP_FINAL, self.mode, self.slot, n, self.out_len), data)
        assert res.status == cm.ST_OK, (_kind_name(self.kind), res)
        self.sent += n
        return not self.parts, res

    def expected(self):
        nbytes = self.out_len or cm.digest_bytes(self.mode)
        return reference(self.kind, self.msg, nbytes, self.key, self.name, self.custom)


def _setup_key(model, kind, key_slot, rng):
    mode, is_hmac = kind
    if mode in cm.KMAC_MODES or is_hmac:
        key = _key_for(kind, rng)
        model.keys.load(key_slot, key)
        return key
    return b""


def _cust_for(kind, rng):
    mode = kind[0]
    rand = lambda n: bytes(rng.getrandbits(8) for _ in range(n))   # noqa: E731
    if mode in (CSHAKE128, CSHAKE256):
        return rand(rng.choice((0, 0, 3, 20, 200))), rand(rng.choice((0, 5, 40)))
    if mode in cm.KMAC_MODES:
        return b"", rand(rng.choice((0, 7, 30)))
    return b"", b""


def _run_session(model, slot, kind, rng, msg_len, out_len=0, key_slot=0):
    key = _setup_key(model, kind, key_slot, rng)
    name, custom = _cust_for(kind, rng)
    s = Session(model, slot, kind, key_slot, rng, msg_len, out_len, name, custom, key)
    while True:
        done, res = s.step()
        if done:
            return s, res


# ------------------------------------------------------------------------------------------
# The model's SHA-2 against hashlib, the slot format against the package and the document
# ------------------------------------------------------------------------------------------
@pytest.mark.parametrize("mode", cm.SHA2_MODES, ids=lambda m: cm.hm.MODE_NAMES[m])
def test_sha2_compression_matches_hashlib(mode, rng):
    b = cm.block_bytes(mode)
    for n in sorted(set(range(0, 10)) | set(range(b - 9, b + 10)) | {2 * b + 3, 1000}):
        msg = bytes(rng.getrandbits(8) for _ in range(n))
        assert cm.sha2_oneshot(mode, msg) == hashlib.new(HASHLIB[mode], msg).digest(), n


def _pkg_text():
    return (ROOT / "rtl" / "pkg" / "hce_pkg.sv").read_text()


def test_encodings_match_package():
    text = _pkg_text()
    assert re.search(r"OP_CLEAR\s*=\s*8'h09", text)
    assert re.search(r"ST_KEY_CHANGED\s*=\s*8'h23", text)
    assert re.search(r"ST_CTX_INVALID\s*=\s*8'h38", text)
    assert re.search(r"ST_CTX_BUSY\s*=\s*8'h39", text)
    assert re.search(r"ST_ECC_CTX\s*=\s*8'h12", text)
    assert re.search(r"FLAG_HMAC = 4;", text)
    states = dict(re.findall(r"(CTX_ST_\w+)\s*=\s*2'd(\d)", text))
    assert {k: int(v) for k, v in states.items()} == {
        "CTX_ST_EMPTY": cm.CTX_ST_EMPTY, "CTX_ST_ABSORB": cm.CTX_ST_ABSORB,
        "CTX_ST_SQUEEZE": cm.CTX_ST_SQUEEZE}
    for name in ("CTX_WORD_W", "CTX_SLOT_WORDS", "CTX_WORD_IDX_W", "CTX_WORD_HDR",
                 "CTX_WORD_CNT", "CTX_CNT_WORDS", "CTX_WORD_STATE", "CTX_SHA2_STATE_WORDS",
                 "CTX_KECCAK_STATE_WORDS", "CTX_WORD_PART", "CTX_PART_WORDS", "CTX_CNT_W",
                 "KEY_GEN_W"):
        found = re.search(r"localparam int unsigned " + name + r" = (\d+);", text)
        assert found and int(found.group(1)) == getattr(cm, name), name


def test_header_layout_matches_package():
    """ctx_hdr_t, declared from bit 63 down, against the model's field table."""
    text = _pkg_text()
    body = re.search(r"typedef struct packed \{([^{}]*)\}\s*ctx_hdr_t;", text).group(1)
    widths = {"key_gen_t": 16, "mode_e": 8, "ctx_state_e": 2}
    bit = 64
    fields = {}
    for line in body.strip().splitlines():
        m = re.match(r"\s*(key_gen_t|mode_e|ctx_state_e|logic(?:\s*\[([^\]]+)\])?)\s+(\w+);",
                     line)
        assert m, line
        if m.group(1) in widths:
            w = widths[m.group(1)]
        elif m.group(2):
            hi = m.group(2).split(":")[0]
            hi = hi.replace("KEY_SLOT_W-1", "3").replace("CTX_OFF_W-1", "7")
            w = int(hi) + 1
        else:
            w = 1
        bit -= w
        fields[m.group(3)] = (bit, w)
    assert bit == 0, "ctx_hdr_t is not 64 bits"
    assert fields == cm.HDR_FIELDS


def test_slot_format_matches_document():
    text = (ROOT / "doc" / "ctx.rst").read_text()
    for name, (low, width) in cm.HDR_FIELDS.items():
        if name.startswith("rsvd"):
            continue
        bits = f"{low + width - 1}:{low}" if width > 1 else f"{low}"
        assert re.search(r"^" + re.escape(bits) + r"\s+``" + name + "``", text, re.M), name
    assert "28 .. 48   partial block" in text
    assert "3 .. 27    Keccak state" in text
    assert cm.CTX_USED_WORDS == 49
    # The partial block holds the largest rate less one byte.
    assert 8 * cm.CTX_PART_WORDS >= max(cm.block_bytes(m) for m in cm.VALID_MODES) - 1
    assert cm.CTX_WORD_STATE + cm.CTX_KECCAK_STATE_WORDS <= cm.CTX_WORD_PART


# ------------------------------------------------------------------------------------------
# Chunked absorb equals one-shot, every mode
# ------------------------------------------------------------------------------------------
@pytest.mark.parametrize("kind", KINDS, ids=_kind_name)
def test_chunked_session_equals_oneshot(kind, rng):
    model = cm.HceCtxModel(DC)
    b = cm.block_bytes(kind[0])
    for trial in range(4):
        msg_len = rng.choice((0, 1, b - 1, b, b + 1, rng.randint(0, 3 * b), 6000))
        out_len = 0
        if kind[0] in cm.XOF_MODES:
            out_len = rng.choice((1, 7, b, b + 1, 500))
        elif kind[0] in cm.KMAC_MODES:
            out_len = rng.choice((8, 32, 100))
        elif rng.random() < 0.3:
            out_len = rng.randint(1, cm.digest_bytes(kind[0]))
        s, res = _run_session(model, trial, kind, rng, msg_len, out_len, key_slot=trial)
        assert res.output == s.expected(), (_kind_name(kind), msg_len, s.sent)
        assert model.state_of(trial) == cm.CTX_ST_EMPTY


def test_every_part_edge_within_a_block(rng):
    """A two-part SHA-256 and SHAKE128 session split at every position of two blocks."""
    for mode in (SHA256, SHAKE128):
        b = cm.block_bytes(mode)
        msg = bytes(rng.getrandbits(8) for _ in range(2 * b + 5))
        want = reference((mode, False), msg, cm.digest_bytes(mode))
        for cut in range(len(msg) + 1):
            model = cm.HceCtxModel(SB)
            assert model.run(desc(cm.OP_INIT, mode, 1, cut), msg[:cut]).status == cm.ST_OK
            res = model.run(desc(cm.OP_FINAL, mode, 1, len(msg) - cut), msg[cut:])
            assert res.output == want, (cm.hm.MODE_NAMES[mode], cut)


def test_interleaved_sessions_all_slots(rng):
    """64 sessions at Datacenter-RoT (4 at Secure-boot), parts interleaved in random order."""
    for cfg in (DC, SB):
        model = cm.HceCtxModel(cfg)
        sessions = []
        for slot in range(cfg.num_ctx):
            kind = rng.choice(KINDS)
            key_slot = slot % cfg.num_keys
            key = b""
            if kind[0] in cm.KMAC_MODES or kind[1]:
                # Sessions that share a key slot share its key: load it once.
                if key_slot not in model.keys.keys:
                    model.keys.load(key_slot, _key_for((KMAC256_M, False), rng))
                key = model.keys.keys[key_slot][0]
            name, custom = _cust_for(kind, rng)
            out_len = rng.choice((0, 33, 200)) if kind[0] in cm.XOF_MODES else 0
            if kind[0] in (KMAC128_M, KMAC256_M):
                out_len = 32
            b = cm.block_bytes(kind[0])
            sessions.append(Session(model, slot, kind, key_slot, rng,
                                    rng.choice((0, 5, b, 3 * b + 7, 2500)), out_len, name,
                                    custom, key))
        live = list(sessions)
        while live:
            s = rng.choice(live)
            done, res = s.step()
            if done:
                assert res.output == s.expected(), (cfg.name, s.slot, _kind_name(s.kind))
                live.remove(s)
        assert all(model.state_of(i) == cm.CTX_ST_EMPTY for i in range(cfg.num_ctx))


# ------------------------------------------------------------------------------------------
# Squeeze continuation
# ------------------------------------------------------------------------------------------
@pytest.mark.parametrize("mode", cm.XOF_MODES, ids=lambda m: cm.hm.MODE_NAMES[m])
def test_squeeze_continuation_equals_one_long_squeeze(mode, rng):
    model = cm.HceCtxModel(DC)
    kind = (mode, False)
    rate = cm.block_bytes(mode)
    for trial in range(3):
        key = _setup_key(model, kind, 2, rng)
        name, custom = _cust_for(kind, rng)
        msg = bytes(rng.getrandbits(8) for _ in range(rng.choice((0, 10, rate, 400))))
        cust = mode in cm.CUST_MODES
        keyed = mode in cm.KMAC_MODES
        res = model.run(desc(cm.OP_INIT, mode, 9, len(msg), key=2 if keyed else 0,
                             n_len=len(name) if cust else 0, s_len=len(custom) if cust else 0),
                        msg, cust=name + custom)
        assert res.status == cm.ST_OK
        # Output lengths that end inside a rate block, exactly at its end (the next squeeze
        # starts with a permutation) and across several blocks.
        lens = [rng.choice((1, rate - 1, rate, 3 * rate + 2)) for _ in range(5)]
        keep = 1 << cm.FLAG_KEEP_CTX
        out = model.run(desc(cm.OP_FINAL, mode, 9, 0, lens[0], flags=keep), b"").output
        assert model.state_of(9) == cm.CTX_ST_SQUEEZE
        for i, n in enumerate(lens[1:]):
            last = i == len(lens) - 2
            res = model.run(desc(cm.OP_SQUEEZE, mode, 9, 0, n, flags=0 if last else keep))
            assert res.status == cm.ST_OK and len(res.output) == n
            out += res.output
        assert model.state_of(9) == cm.CTX_ST_EMPTY
        assert out == reference(kind, msg, sum(lens), key, name, custom), lens


def test_squeeze_default_length_and_position(rng):
    """OP_SQUEEZE with olen 0 writes the mode's default length; the saved offset is the
    position within the rate block (1 to the rate)."""
    model = cm.HceCtxModel(SB)
    keep = 1 << cm.FLAG_KEEP_CTX
    model.run(desc(cm.OP_INIT, SHAKE256, 0, 3), b"abc")
    out = model.run(desc(cm.OP_FINAL, SHAKE256, 0, 0, 136, flags=keep)).output
    hdr = cm.unpack_header(model.slots[0].words[cm.CTX_WORD_HDR])
    assert hdr["sqz_off"] == 136 and hdr["state"] == cm.CTX_ST_SQUEEZE
    out += model.run(desc(cm.OP_SQUEEZE, SHAKE256, 0, 0, 0, flags=keep)).output
    assert cm.unpack_header(model.slots[0].words[cm.CTX_WORD_HDR])["sqz_off"] == 64
    assert out == hashlib.shake_256(b"abc").digest(200)


# ------------------------------------------------------------------------------------------
# Bad input: a clear status and nothing changed
# ------------------------------------------------------------------------------------------
def _snapshot(model):
    return [(s.valid, list(s.words), set(s.uncorr)) for s in model.slots]


BAD_DESCS = [
    # (name, descriptor, status)
    ("slot past the count", desc(cm.OP_UPDATE, SHA256, 4, 1), cm.ST_BAD_FIELD),
    ("opcode not defined", desc(0x0A, SHA256, 0), cm.ST_BAD_OPCODE),
    ("mode not defined", desc(cm.OP_UPDATE, 0x06, 0), cm.ST_BAD_MODE),
    ("squeeze of a fixed-output mode", desc(cm.OP_SQUEEZE, SHA256, 0, 0, 32), cm.ST_BAD_MODE),
    ("reserved flag", desc(cm.OP_UPDATE, SHA256, 0, flags=0x20), cm.ST_BAD_FIELD),
    ("HMAC flag on an update", desc(cm.OP_UPDATE, SHA256, 0, flags=1 << 4), cm.ST_BAD_FIELD),
    ("HMAC flag with SHA-3", desc(cm.OP_INIT, cm.hm.MODE_SHA3_256, 0, flags=1 << 4),
     cm.ST_BAD_FIELD),
    ("KEEP_CTX on an update", desc(cm.OP_UPDATE, SHAKE128, 0, flags=1 << 2), cm.ST_BAD_FIELD),
    ("KEEP_CTX on a fixed-output final", desc(cm.OP_FINAL, SHA256, 0, flags=1 << 2),
     cm.ST_BAD_FIELD),
    ("key on an unkeyed part", desc(cm.OP_UPDATE, SHA256, 0, key=1), cm.ST_BAD_FIELD),
    ("key slot past the count", desc(cm.OP_INIT, KMAC128_M, 0, key=2), cm.ST_BAD_FIELD),
    ("N and S on an update", desc(cm.OP_UPDATE, CSHAKE128, 0, s_len=3), cm.ST_BAD_FIELD),
    ("KMAC with a function name", desc(cm.OP_INIT, KMAC128_M, 0, n_len=4), cm.ST_BAD_FIELD),
    ("output on an update", desc(cm.OP_UPDATE, SHAKE128, 0, 0, 16), cm.ST_BAD_LENGTH),
    ("output on an init", desc(cm.OP_INIT, SHA256, 0, 0, 40), cm.ST_BAD_LENGTH),
    ("final longer than the digest", desc(cm.OP_FINAL, SHA256, 0, 0, 33), cm.ST_BAD_LENGTH),
    ("source on a squeeze", desc(cm.OP_SQUEEZE, SHAKE128, 0, 5, 16), cm.ST_BAD_LENGTH),
    ("source on a clear", desc(cm.OP_CLEAR, 0, 0, 5), cm.ST_BAD_LENGTH),
]


@pytest.mark.parametrize("name,bad,status", BAD_DESCS, ids=[b[0] for b in BAD_DESCS])
def test_descriptor_checks_change_nothing(name, bad, status, rng):
    model = cm.HceCtxModel(SB)
    msg = bytes(rng.getrandbits(8) for _ in range(150))
    assert model.run(desc(cm.OP_INIT, SHA256, 0, 70), msg[:70]).status == cm.ST_OK
    before = _snapshot(model)
    data = bytes(bad.src_len)
    assert model.run(bad, data).status == status
    assert _snapshot(model) == before
    res = model.run(desc(cm.OP_FINAL, SHA256, 0, 80), msg[70:])
    assert res.output == hashlib.sha256(msg).digest()


def test_session_checks_change_nothing(rng):
    """C2: parts on an empty slot, on a session of another mode, in the wrong state."""
    model = cm.HceCtxModel(SB)
    keep = 1 << cm.FLAG_KEEP_CTX
    model.run(desc(cm.OP_INIT, SHA256, 0, 3), b"abc")
    model.run(desc(cm.OP_INIT, SHAKE128, 1, 3), b"xyz")
    model.run(desc(cm.OP_FINAL, SHAKE128, 1, 0, 10, flags=keep))
    cases = [
        (desc(cm.OP_UPDATE, SHA256, 2, 1), cm.ST_CTX_INVALID),          # empty slot
        (desc(cm.OP_FINAL, SHA256, 3, 0), cm.ST_CTX_INVALID),           # empty slot
        (desc(cm.OP_SQUEEZE, SHAKE128, 2, 0, 5), cm.ST_CTX_INVALID),    # empty slot
        (desc(cm.OP_UPDATE, cm.hm.MODE_SHA224, 0, 1), cm.ST_CTX_INVALID),  # other mode
        (desc(cm.OP_SQUEEZE, SHAKE128, 0, 0, 5), cm.ST_CTX_INVALID),    # non-XOF session
        (desc(cm.OP_SQUEEZE, SHAKE256, 1, 0, 5), cm.ST_CTX_INVALID),    # other XOF mode
        (desc(cm.OP_UPDATE, SHAKE128, 1, 1), cm.ST_CTX_INVALID),        # squeeze state
        (desc(cm.OP_FINAL, SHAKE128, 1, 0, 5), cm.ST_CTX_INVALID),      # squeeze state
    ]
    shake_session = model.run(desc(cm.OP_SQUEEZE, SHAKE128, 1, 0, 5, flags=keep)).output
    for bad, status in cases:
        before = _snapshot(model)
        res = model.run(bad, bytes(bad.src_len))
        assert res.status == status and res.output == b"", bad.describe()
        assert _snapshot(model) == before, bad.describe()
    assert model.run(desc(cm.OP_FINAL, SHA256, 0, 0)).output == hashlib.sha256(b"abc").digest()
    rest = model.run(desc(cm.OP_SQUEEZE, SHAKE128, 1, 0, 20)).output
    assert shake_session + rest == hashlib.shake_128(b"xyz").digest(35)[10:]


@pytest.mark.parametrize("fault", ["read", "abort", "parity"])
def test_failed_part_changes_nothing(fault, rng):
    model = cm.HceCtxModel(DC)
    msg = bytes(rng.getrandbits(8) for _ in range(300))
    model.run(desc(cm.OP_INIT, cm.hm.MODE_SHA512, 5, 100), msg[:100])
    before = _snapshot(model)
    kw = {"read": {"read_status": cm.ST_RD_SLVERR}, "abort": {"fault": cm.ST_ABORTED},
          "parity": {"fault": cm.ST_STATE_PARITY}}[fault]
    want = {"read": cm.ST_RD_SLVERR, "abort": cm.ST_ABORTED, "parity": cm.ST_STATE_PARITY}
    for op in (cm.OP_UPDATE, cm.OP_FINAL):
        res = model.run(desc(op, cm.hm.MODE_SHA512, 5, 77), bytes(77), **kw)
        assert res.status == want[fault] and res.output == b""
        assert _snapshot(model) == before
    res = model.run(desc(cm.OP_FINAL, cm.hm.MODE_SHA512, 5, 200), msg[100:])
    assert res.output == hashlib.sha512(msg).digest()


def test_read_error_is_reported_before_a_context_status():
    model = cm.HceCtxModel(SB)
    res = model.run(desc(cm.OP_UPDATE, SHA256, 0, 4), bytes(4), read_status=cm.ST_RD_DECERR)
    assert res.status == cm.ST_RD_DECERR


# ------------------------------------------------------------------------------------------
# Double-bit and single-bit errors in a slot
# ------------------------------------------------------------------------------------------
@pytest.mark.parametrize("word", [cm.CTX_WORD_HDR, cm.CTX_WORD_CNT, cm.CTX_WORD_STATE + 5,
                                  cm.CTX_WORD_PART],
                         ids=["header", "count", "state", "partial"])
def test_double_bit_error_ends_only_that_part(word, rng):
    model = cm.HceCtxModel(DC)
    sessions = [_start(model, slot, SHA256, rng) for slot in range(4)]
    model.inject(2, word)
    res = model.run(desc(cm.OP_UPDATE, SHA256, 2, 64), bytes(64))
    assert res.status == cm.ST_ECC_CTX and res.uncorrectable == [word]
    assert model.state_of(2) == cm.CTX_ST_EMPTY
    assert all(w == 0 for w in model.slots[2].words[:cm.CTX_USED_WORDS])
    assert model.run(desc(cm.OP_FINAL, SHA256, 2, 0)).status == cm.ST_CTX_INVALID
    for slot in (0, 1, 3):
        res = model.run(desc(cm.OP_FINAL, SHA256, slot, 0))
        assert res.output == hashlib.sha256(sessions[slot]).digest()


def _start(model, slot, mode, rng, n=None):
    # A session of more than one block with a partial block left (the slot's partial words used).
    if n is None:
        n = rng.choice([k for k in range(65, 201) if k % cm.block_bytes(mode) != 0])
    msg = bytes(rng.getrandbits(8) for _ in range(n))
    assert model.run(desc(cm.OP_INIT, mode, slot, n), msg).status == cm.ST_OK
    assert n % cm.block_bytes(mode) != 0 or n == 0
    return msg


def test_error_in_a_word_the_restore_does_not_read(rng):
    """A state word is not read when the core still holds the state (affinity) or when the
    update absorbs no whole block; the commit then rewrites or keeps it."""
    model = cm.HceCtxModel(SB)
    msg = _start(model, 0, SHA256, rng, n=70)
    model.inject(0, cm.CTX_WORD_STATE)
    res = model.run(desc(cm.OP_UPDATE, SHA256, 0, 2), msg[:2])       # 6 + 2 < 64: no block
    assert res.status == cm.ST_OK and res.uncorrectable == []
    res = model.run(desc(cm.OP_UPDATE, SHA256, 0, 100), bytes(100), resident=True)
    assert res.status == cm.ST_OK and res.uncorrectable == []
    assert cm.CTX_WORD_STATE not in model.slots[0].uncorr              # rewritten
    out = model.run(desc(cm.OP_FINAL, SHA256, 0, 0)).output
    assert out == hashlib.sha256(msg + msg[:2] + bytes(100)).digest()


def test_single_bit_error_is_corrected(rng):
    model = cm.HceCtxModel(SB)
    msg = _start(model, 3, SHA256, rng)
    model.inject(3, cm.CTX_WORD_STATE + 1, double=False)
    model.inject(3, cm.CTX_WORD_HDR, double=False)
    res = model.run(desc(cm.OP_FINAL, SHA256, 3, 0))
    assert res.status == cm.ST_OK and sorted(res.corrected) == [0, 4]
    assert res.output == hashlib.sha256(msg).digest()


# ------------------------------------------------------------------------------------------
# Keyed sessions
# ------------------------------------------------------------------------------------------
@pytest.mark.parametrize("event", ["reload", "zeroize"])
@pytest.mark.parametrize("mode,is_hmac", [(SHA256, True), (KMAC256_M, False)],
                         ids=["HMAC-SHA-256", "KMAC256"])
def test_key_changed_since_init(event, mode, is_hmac, rng):
    model = cm.HceCtxModel(DC)
    key = bytes(range(40))
    model.keys.load(7, key)
    flags = (1 << cm.FLAG_HMAC) if is_hmac else 0
    assert model.run(desc(cm.OP_INIT, mode, 11, 5, flags=flags, key=7), b"hello").status == \
        cm.ST_OK
    if event == "reload":
        model.keys.load(7, key)          # the same bytes again: still a new load
    else:
        model.keys.zeroize(7)
    res = model.run(desc(cm.OP_UPDATE, mode, 11, 3), b"abc")
    assert res.status == cm.ST_KEY_CHANGED
    assert model.state_of(11) == cm.CTX_ST_EMPTY
    assert model.run(desc(cm.OP_FINAL, mode, 11, 0, 32)).status == cm.ST_CTX_INVALID


def test_zeroize_while_a_keyed_part_runs(rng):
    model = cm.HceCtxModel(DC)
    key = bytes(range(64))
    model.keys.load(1, key)
    flags = 1 << cm.FLAG_HMAC
    model.run(desc(cm.OP_INIT, cm.hm.MODE_SHA384, 4, 9, flags=flags, key=1), b"123456789")
    res = model.run(desc(cm.OP_UPDATE, cm.hm.MODE_SHA384, 4, 3), b"abc", key_zeroize=True)
    assert res.status == cm.ST_KEY_ZEROIZED and model.state_of(4) == cm.CTX_ST_EMPTY
    # A failed OP_INIT leaves the slot as it was, whatever the status.
    msg = _start(model, 5, SHA256, rng)
    model.keys.load(1, key)
    before = _snapshot(model)
    res = model.run(desc(cm.OP_INIT, SHA256, 5, 2, flags=flags, key=1), b"zz", key_zeroize=True)
    assert res.status == cm.ST_KEY_ZEROIZED and _snapshot(model) == before
    assert model.run(desc(cm.OP_FINAL, SHA256, 5, 0)).output == hashlib.sha256(msg).digest()


def test_keyed_init_key_statuses():
    model = cm.HceCtxModel(DC)
    flags = 1 << cm.FLAG_HMAC
    assert model.run(desc(cm.OP_INIT, SHA256, 0, 0, flags=flags, key=3)).status == \
        cm.ST_KEY_EMPTY
    model.keys.load(3, b"k" * 20, policy=1 << KMAC128_M)
    assert model.run(desc(cm.OP_INIT, SHA256, 0, 0, flags=flags, key=3)).status == \
        cm.ST_KEY_POLICY
    assert model.state_of(0) == cm.CTX_ST_EMPTY
    assert model.run(desc(cm.OP_INIT, KMAC128_M, 0, 0, key=3)).status == cm.ST_OK


def test_hmac_part_keyed_kind_comes_from_the_slot(rng):
    """An OP_UPDATE and OP_FINAL with SHA-256 continue an HMAC-SHA-256 session."""
    model = cm.HceCtxModel(SB)
    key = bytes(rng.getrandbits(8) for _ in range(33))
    model.keys.load(0, key)
    msg = bytes(rng.getrandbits(8) for _ in range(500))
    model.run(desc(cm.OP_INIT, SHA256, 2, 0, flags=1 << cm.FLAG_HMAC, key=0), b"")
    model.run(desc(cm.OP_UPDATE, SHA256, 2, 250), msg[:250])
    out = model.run(desc(cm.OP_FINAL, SHA256, 2, 250, 16), msg[250:]).output
    assert out == reference((SHA256, True), msg, 16, key)


# ------------------------------------------------------------------------------------------
# Clear, reset
# ------------------------------------------------------------------------------------------
def test_clear_and_reset(rng):
    model = cm.HceCtxModel(SB)
    for slot in range(SB.num_ctx):
        _start(model, slot, SHAKE256, rng)
    assert model.run(desc(cm.OP_CLEAR, 0x55, 1)).status == cm.ST_OK     # the mode is ignored
    assert model.state_of(1) == cm.CTX_ST_EMPTY
    assert all(w == 0 for w in model.slots[1].words[:cm.CTX_USED_WORDS])
    assert model.run(desc(cm.OP_CLEAR, 0, 1)).status == cm.ST_OK        # an empty slot too
    assert model.run(desc(cm.OP_UPDATE, SHAKE256, 1, 0)).status == cm.ST_CTX_INVALID
    model.reset()
    for slot in range(SB.num_ctx):
        assert model.state_of(slot) == cm.CTX_ST_EMPTY
        assert model.run(desc(cm.OP_FINAL, SHAKE256, slot, 0)).status == cm.ST_CTX_INVALID
    assert model.run(desc(cm.OP_INIT, SHAKE256, 0, 1), b"a").status == cm.ST_OK
    assert model.run(desc(cm.OP_FINAL, SHAKE256, 0, 0)).output == \
        hashlib.shake_256(b"a").digest(64)


def test_init_replaces_a_session(rng):
    model = cm.HceCtxModel(SB)
    _start(model, 0, SHA256, rng)
    model.run(desc(cm.OP_INIT, cm.hm.MODE_SHA3_256, 0, 2), b"hi")
    assert model.run(desc(cm.OP_FINAL, cm.hm.MODE_SHA3_256, 0, 0)).output == \
        hashlib.sha3_256(b"hi").digest()


# ------------------------------------------------------------------------------------------
# Dispatcher rules: busy across queues, order within a queue, park, affinity
# ------------------------------------------------------------------------------------------
def test_slot_table_rules():
    t = cm.HceSlotTable(DC)
    assert t.decide(0, 5, core_free=1) == (cm.DISPATCH_RUN, 1)
    t.dispatch(0, 5, 1)
    # Another queue: ST_CTX_BUSY at once; the same queue: right behind the holder.
    assert t.decide(3, 5, core_free=2) == (cm.DISPATCH_BUSY, None)
    assert t.decide(0, 5, core_free=2) == (cm.DISPATCH_RUN, 1)
    t.dispatch(0, 5, 1)
    # The holder's core is full: the next part parks; a part of its slot behind it stalls
    # its queue, a part of another slot of the same queue passes it.
    assert t.decide(0, 5, core_free=2) == (cm.DISPATCH_PARK, None)
    t.park_job(0, 5)
    assert t.decide(0, 5, core_free=2) == (cm.DISPATCH_STALL, None)
    assert t.decide(0, 6, core_free=2) == (cm.DISPATCH_RUN, 2)
    t.dispatch(0, 6, 2)
    assert t.decide(3, 6, core_free=3) == (cm.DISPATCH_BUSY, None)
    t.retire(1)
    t.retire(1)
    # The slot is free: the parked part goes to its resident core, which is idle.
    assert t.held[5] == 0
    assert t.decide(0, 5, core_free=3, parked=True) == (cm.DISPATCH_RUN, 1)
    t.dispatch(0, 5, 1)
    assert t.park[0] is None
    t.retire(1)
    # Another queue may take the slot once it is free; a busy resident core is not waited
    # for.
    t.dispatch(7, None, 1)                      # a hash job on core 1 evicts the residency
    assert t.resident_core(5) is None
    assert t.decide(4, 5, core_free=0) == (cm.DISPATCH_RUN, 0)
    t.dispatch(4, 5, 0)
    t.retire(0)
    t.dispatch(2, None, 0)                      # core 0 busy with another job
    t.resident[0] = 5                           # (as if the hash had not evicted it)
    assert t.decide(4, 5, core_free=3) == (cm.DISPATCH_RUN, 3)
    assert t.dispatched == 5 and t.affinity_hits == 2


def test_slot_table_failed_part_drops_residency():
    t = cm.HceSlotTable(SB)
    t.dispatch(0, 2, 0)
    t.retire(0, status=cm.ST_RD_SLVERR)
    assert t.resident_core(2) is None and t.held[2] == 0
    t.dispatch(1, 2, 0)
    t.retire(0, ends_session=True)
    assert t.resident_core(2) is None


def test_two_queues_submit_parts_of_one_session(rng):
    """Queues 0 and 1 send UPDATE parts of one session at random times while parts are in
    flight on random cores: a part of the queue that does not hold the slot gets ST_CTX_BUSY
    and changes nothing (software submits it again), parts of the holding queue keep their
    order, and every part takes effect exactly once."""
    t = cm.HceSlotTable(DC)
    model = cm.HceCtxModel(DC)
    slot = 3
    assert model.run(desc(cm.OP_INIT, SHA256, slot, 0)).status == cm.ST_OK
    pending = {q: [bytes([q]) * rng.randint(0, 150) + bytes([i]) for i in range(12)]
               for q in (0, 1)}
    every_part = [d for q in (0, 1) for d in pending[q]]
    applied = []
    busy = 0
    parked = {0: False, 1: False}
    for _ in range(20000):
        if not any(pending.values()) and not any(t.core_jobs):
            break
        if any(t.core_jobs) and rng.random() < 0.4:
            core = rng.choice([c for c in range(DC.num_cores) if t.core_jobs[c]])
            t.retire(core)
            continue
        live = [q for q in (0, 1) if pending[q]]
        if not live:
            continue
        q = rng.choice(live)
        room = [c for c in range(DC.num_cores) if len(t.core_jobs[c]) < t.max_jobs]
        action, core = t.decide(q, slot, rng.choice(room) if room else None, parked[q])
        if action == cm.DISPATCH_BUSY:
            assert t.owner_queue[slot] != q and t.held[slot] > 0
            busy += 1
            pending[q].append(pending[q].pop(0))      # submitted again, at the tail
        elif action == cm.DISPATCH_PARK and not parked[q]:
            t.park_job(q, slot)
            parked[q] = True
        elif action == cm.DISPATCH_RUN:
            data = pending[q].pop(0)
            t.dispatch(q, slot, core)
            parked[q] = False
            # Two jobs of one slot are only ever on one core at a time.
            assert sum(slot in jobs for jobs in t.core_jobs) == 1
            res = model.run(desc(cm.OP_UPDATE, SHA256, slot, len(data)), data)
            assert res.status == cm.ST_OK
            applied.append(data)
    else:
        pytest.fail("watchdog: the two queues did not drain in 20,000 steps")
    assert busy > 0, "the test never made the two queues collide"
    assert sorted(applied) == sorted(every_part)      # each part took effect once
    out = model.run(desc(cm.OP_FINAL, SHA256, slot, 0)).output
    assert out == hashlib.sha256(b"".join(applied)).digest()


def test_cshake_without_n_and_s_is_shake(rng):
    model = cm.HceCtxModel(SB)
    msg = bytes(rng.getrandbits(8) for _ in range(300))
    model.run(desc(cm.OP_INIT, CSHAKE256, 0, 100), msg[:100])
    assert cm.unpack_header(model.slots[0].words[cm.CTX_WORD_HDR])["no_cust"] == 1
    out = model.run(desc(cm.OP_FINAL, CSHAKE256, 0, 200, 50), msg[100:]).output
    assert out == hashlib.shake_256(msg).digest(50)


def test_prefix_read_for_chain_jobs(rng):
    """SEQ_PRE_CTX: the chaining value of an unkeyed SHA-2 session of whole blocks; hashing a
    template from it with the session's byte count in the padding equals hashlib over the
    session's bytes and the template."""
    model = cm.HceCtxModel(DC)
    for mode in (SHA256, cm.hm.MODE_SHA512):
        b = cm.block_bytes(mode)
        pre = bytes(rng.getrandbits(8) for _ in range(2 * b))
        model.run(desc(cm.OP_INIT, mode, 0, b), pre[:b])
        model.run(desc(cm.OP_UPDATE, mode, 0, b), pre[b:])
        status, chain, count = model.prefix(0, mode)
        assert status == cm.ST_OK and count == 2 * b
        tmpl = bytes(rng.getrandbits(8) for _ in range(40))
        h = cm._sha2_chain(mode, chain, cm._sha2_padded(mode, tmpl, count + len(tmpl)))
        assert cm.sha2_digest_of_chain(mode, h) == hashlib.new(HASHLIB[mode], pre + tmpl).digest()
    # Invalid prefixes: a partial block, another mode, a keyed session, no block, empty.
    model.run(desc(cm.OP_UPDATE, cm.hm.MODE_SHA512, 0, 1), b"x")
    assert model.prefix(0, cm.hm.MODE_SHA512)[0] == cm.ST_CTX_INVALID
    assert model.prefix(0, SHA256)[0] == cm.ST_CTX_INVALID
    model.keys.load(0, b"key")
    model.run(desc(cm.OP_INIT, SHA256, 1, 0, flags=1 << cm.FLAG_HMAC, key=0))
    assert model.prefix(1, SHA256)[0] == cm.ST_CTX_INVALID
    model.run(desc(cm.OP_INIT, SHA256, 2, 0))
    assert model.prefix(2, SHA256)[0] == cm.ST_CTX_INVALID
    assert model.prefix(3, SHA256)[0] == cm.ST_CTX_INVALID
    # An uncorrectable word read by the prefix read clears the slot.
    model.run(desc(cm.OP_INIT, SHA256, 4, 64), bytes(64))
    model.inject(4, cm.CTX_WORD_STATE + 7)
    assert model.prefix(4, SHA256)[0] == cm.ST_ECC_CTX
    assert model.state_of(4) == cm.CTX_ST_EMPTY
