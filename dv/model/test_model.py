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


@pytest.fixture(autouse=True)
def _seeded(request, seed):
    """Each test draws its inputs from its own seed (dv/conftest.py runs every seed of the
    list), so that it repeats alone, in any order and in any pytest worker."""
    stimulus = f"20261218-{seed}-{request.node.originalname}"
    print(f"model stimulus seed {stimulus!r} (HCE_SEED={seed})")
    RNG.seed(stimulus)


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


@pytest.mark.parametrize("strength", [128, 256])
def test_kmac_model_paths_agree(strength):
    """The plain-Python KMAC (used for short keys, short tags and KMACXOF) and pycryptodome's
    (used elsewhere) agree wherever both apply, at the edges of pycryptodome's range too."""
    mode = m.MODE_KMAC128 if strength == 128 else m.MODE_KMAC256
    floor = 16 if strength == 128 else 32
    for klen, out in ((floor, 8), (64, 8), (floor, 200), (RNG.randrange(floor, 65), 33)):
        key, msg, cust = _rand(klen), _rand(RNG.randrange(0, 400)), _rand(RNG.choice([0, 7]))
        assert k.kmac(key, msg, strength, out, cust) == m.kmac_bytes(mode, key, msg, out,
                                                                     custom=cust)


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


@pytest.mark.parametrize("mode", m.SHA2_MODES)
def test_hmac_truncated_tags(mode):
    """An output length under the digest size gives the first bytes of the HMAC tag."""
    name = m.HASHLIB_NAMES[mode]
    for out in (1, 7, m.digest_bytes(mode) - 1):
        key, msg = _rand(RNG.randrange(0, 65)), _rand(RNG.randrange(0, 200))
        ref = hmac.new(key, msg, lambda d=b"": hashlib.new(name, d)).digest()[:out]
        res = m.engine_job(m.OP_MAC, mode, msg, out, key)
        assert res.status == m.ST_OK and res.data == ref
    over = m.engine_job(m.OP_MAC, mode, b"x", m.digest_bytes(mode) + 1, b"k")
    assert over.status == m.ST_BAD_LENGTH and over.data == b""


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


# ------------------------------------------------------------------------------------------
# Queue, descriptor and completion model (hce_queue_model) against the programming model
# ------------------------------------------------------------------------------------------
from model import hce_queue_model as qm  # noqa: E402


class _QmMem:
    """Byte memory for the queue model: sparse, zero where never written."""

    def __init__(self):
        self.data = {}

    def write(self, addr, data):
        for i, b in enumerate(data):
            self.data[addr + i] = b

    def read(self, addr, length):
        return bytes(self.data.get(addr + i, 0) for i in range(length))


def _qm(faults=(), cfg=qm.CFG_DATACENTER_ROT, opcodes=(qm.OP_NOP, qm.OP_HASH, qm.OP_MAC)):
    mem = _QmMem()

    def fault(addr, length, is_write):
        worst = qm.AXI_OKAY
        for start, stop, resp, wr in faults:
            if wr == is_write and start < addr + length and addr < stop:
                worst = max(worst, resp)
        return worst

    model = qm.HceQueueModel(cfg, mem, fault, supported_opcodes=opcodes)
    model.configure_queue(0, 0x10000, 2, 0x20000, 2)
    return model, mem


def _qm_desc(mem, mode=qm.MODE_SHA256, msg=b"abc", **kw):
    mem.write(0x30000, msg)
    d = qm.HceDescriptor(mode=mode, src_addr=0x30000, src_len=len(msg), dst_addr=0x40000,
                         tag=0x1234, **kw)
    return d


def _pkg_struct_bytes(name):
    """{field: (first byte, bytes)} of a packed struct of hce_pkg, declared from its last
    byte down to byte 0."""
    text = (ROOT / "rtl" / "pkg" / "hce_pkg.sv").read_text()
    body = re.search(r"typedef struct packed \{(.*?)\}\s*" + name + ";", text, re.S).group(1)
    widths = {"ADDR_W": 64, "LEN_W": 32, "TAG_W": 16, "RING_IDX_W": 16}
    fields = []
    for width, fname in re.findall(r"logic\s*\[(\w+)(?:-1)?:0\]\s*(\w+);", body):
        bits = widths[width] if width in widths else int(width) + 1
        fields.append((fname, bits // 8))
    pos = sum(n for _, n in fields)
    out = {}
    for fname, n in fields:
        pos -= n
        out[fname] = (pos, n)
    return out


def test_qm_descriptor_layout():
    """Byte offsets of the programming model's descriptor table and of hce_pkg's desc_t and
    desc_cust_t."""
    d = qm.HceDescriptor(opcode=0x01, mode=0x02, flags=0x03, key_slot=0x04, rsvd4=0x05,
                         ctx_slot=0x06, tag=0x0807, src_addr=0x100F0E0D0C0B0A09,
                         src_len=0x14131211, out_len=0x18171615, dst_addr=0x201F1E1D1C1B1A19,
                         cust_addr=0x2827262524232221, n_len=0x2A29, s_len=0x2C2B,
                         spec_tail=bytes(range(0x2D, 0x41)))
    raw = d.pack()
    assert raw == bytes(range(1, 65))
    assert qm.HceDescriptor.unpack(raw) == d
    pkg = _pkg_struct_bytes("desc_t")
    cust = _pkg_struct_bytes("desc_cust_t")
    for fname, value in (("opcode", d.opcode), ("mode", d.mode), ("flags", d.flags),
                         ("key_slot", d.key_slot), ("rsvd4", d.rsvd4), ("ctx_slot", d.ctx_slot),
                         ("tag", d.tag), ("src_addr", d.src_addr), ("src_len", d.src_len),
                         ("out_len", d.out_len), ("dst_addr", d.dst_addr)):
        pos, n = pkg[fname]
        assert int.from_bytes(raw[pos:pos + n], "little") == value, fname
    for fname, value in (("cust_addr", d.cust_addr), ("n_len", d.n_len), ("s_len", d.s_len)):
        pos, n = cust[fname]
        assert int.from_bytes(raw[32 + pos:32 + pos + n], "little") == value, fname


def test_qm_completion_layout():
    rec = qm.HceCompletion(tag=0x0201, opcode=0x03, status=0x04, phase=0x05, queue=0x06,
                           sq_index=0x0807, out_bytes=0x0C0B0A09, detail=0x100F0E0D)
    raw = rec.pack()
    assert raw == bytes(range(1, 17))
    assert qm.HceCompletion.unpack(raw) == rec
    pkg = _pkg_struct_bytes("cpl_t")
    for fname in ("tag", "opcode", "status", "phase", "queue", "sq_index", "out_bytes",
                  "detail"):
        pos, n = pkg[fname]
        assert int.from_bytes(raw[pos:pos + n], "little") == getattr(rec, fname), fname


def test_qm_defines_every_package_opcode():
    """Every opcode of opcode_e is a defined opcode of the queue model (programming model,
    "Descriptor": NOP to CLEAR), so that none ends with ST_BAD_OPCODE as undefined once its
    unit is built."""
    pkg = _pkg_enum("opcode_e")
    assert set(pkg.values()) == qm.OPCODES_DEFINED
    for name, value in pkg.items():
        assert getattr(qm, name) == value, name


def test_qm_descriptor_checks_in_order():
    """Programming model, "Descriptor checks": the first failing check is the status."""
    model, mem = _qm()
    cases = [
        (dict(opcode=qm.OP_NOP, mode=0xFF, flags=0xF0, rsvd4=1), qm.ST_OK),
        (dict(opcode=0x09), qm.ST_BAD_OPCODE),
        (dict(opcode=qm.OP_CHAIN, mode=0xFF), qm.ST_BAD_OPCODE),   # not built
        (dict(mode=0x06, flags=0x10), qm.ST_BAD_MODE),
        (dict(mode=qm.MODE_KMAC128), qm.ST_BAD_MODE),
        (dict(opcode=qm.OP_MAC, mode=qm.MODE_SHA3_256), qm.ST_BAD_MODE),
        (dict(opcode=qm.OP_MAC, mode=qm.MODE_CSHAKE128), qm.ST_BAD_MODE),
        (dict(rsvd4=1, out_len=99), qm.ST_BAD_FIELD),
        (dict(flags=0x80), qm.ST_BAD_FIELD),
        (dict(opcode=qm.OP_MAC, key_slot=16, out_len=99), qm.ST_BAD_FIELD),
        (dict(mode=qm.MODE_CSHAKE256, spec_tail=bytes(19) + b"\x01"), qm.ST_BAD_FIELD),
        (dict(opcode=qm.OP_MAC, mode=qm.MODE_KMAC256, n_len=4), qm.ST_BAD_FIELD),
        (dict(out_len=33), qm.ST_BAD_LENGTH),
        (dict(mode=qm.MODE_SHA3_512, out_len=65), qm.ST_BAD_LENGTH),
        (dict(opcode=qm.OP_MAC, mode=qm.MODE_SHA384, out_len=49), qm.ST_BAD_LENGTH),
        (dict(mode=qm.MODE_SHAKE128, out_len=5000), qm.ST_OK),
        (dict(opcode=qm.OP_MAC, mode=qm.MODE_KMAC128, out_len=5000), qm.ST_KEY_EMPTY),
        (dict(opcode=qm.OP_MAC, mode=qm.MODE_SHA256, key_slot=15), qm.ST_KEY_EMPTY),
    ]
    for fields, status in cases:
        exp = model.predict(0, 0, _qm_desc(mem, **fields))
        assert exp.status == status, fields
        if status != qm.ST_OK:
            assert exp.output == b"" and exp.write_range is None, fields
    # Secure-boot has two key slots.
    sb, mem = _qm(cfg=qm.CFG_SECURE_BOOT)
    assert sb.predict(0, 0, _qm_desc(mem, opcode=qm.OP_MAC, key_slot=2)).status == \
        qm.ST_BAD_FIELD


def test_qm_outputs_match_hashlib():
    model, mem = _qm()
    msg = _rand(300)
    for mode, name in qm.HASHLIB_NAMES.items():
        full = hashlib.new(name, msg).digest()
        for out_len in (0, 1, len(full)):
            exp = model.predict(0, 0, _qm_desc(mem, mode, msg, out_len=out_len))
            want = full[:out_len or len(full)]
            assert exp.status == qm.ST_OK and exp.output == want and exp.out_bytes == len(want)
            assert exp.write_range == (0x40000, len(want))
    for mode, ref, default in ((qm.MODE_SHAKE128, hashlib.shake_128, 32),
                               (qm.MODE_SHAKE256, hashlib.shake_256, 64)):
        for out_len in (0, 1, 168, 169, 1000):
            exp = model.predict(0, 0, _qm_desc(mem, mode, msg, out_len=out_len))
            assert exp.output == ref(msg).digest(out_len or default)
    # cSHAKE: N then S at cust_addr.
    mem.write(0x50000, b"NAMEcustom")
    exp = model.predict(0, 0, _qm_desc(mem, qm.MODE_CSHAKE256, msg, out_len=77,
                                       cust_addr=0x50000, n_len=4, s_len=6))
    assert exp.output == cSHAKE256._new(msg, b"custom", b"NAME").read(77)


def test_qm_bus_errors():
    sq_slot = 0x10000 + 64 * 1
    faults = [(sq_slot, sq_slot + 64, qm.AXI_SLVERR, False),
              (0x30000 + 5, 0x30000 + 6, qm.AXI_SLVERR, False),
              (0x30000 + 7, 0x30000 + 8, qm.AXI_DECERR, False),
              (0x40000, 0x40001, qm.AXI_DECERR, True)]
    model, mem = _qm(faults)
    d = _qm_desc(mem, msg=_rand(4))      # reads bytes 0..3: no fault
    exp = model.predict(0, 1, d)
    assert exp.status == qm.ST_DESC_SLVERR and exp.tag is None and exp.opcode is None
    assert model.predict(0, 0, _qm_desc(mem, msg=_rand(6))).status == qm.ST_RD_SLVERR
    # DECERR over SLVERR when a read touches both.
    assert model.predict(0, 0, _qm_desc(mem, msg=_rand(8))).status == qm.ST_RD_DECERR
    # Read error before the key status.
    assert model.predict(0, 0, _qm_desc(mem, msg=_rand(8), opcode=qm.OP_MAC)).status == \
        qm.ST_RD_DECERR
    exp = model.predict(0, 0, _qm_desc(mem, msg=_rand(4)))
    assert exp.status == qm.ST_WR_DECERR and exp.out_bytes is None
    assert exp.write_range == (0x40000, 32)
    # An N/S read error of cSHAKE is a read error too.
    faults.append((0x50000, 0x50001, qm.AXI_SLVERR, False))
    model, mem = _qm(faults)
    assert model.predict(0, 0, _qm_desc(mem, qm.MODE_CSHAKE128, _rand(4), cust_addr=0x50000,
                                        n_len=1)).status == qm.ST_RD_SLVERR


def test_qm_ring_phase_and_matching():
    """Records match by sq_index in any order; the phase is 1 on the first pass over the
    completion ring and flips at each wrap; a duplicate record is an error."""
    model, mem = _qm()
    st = model.queues[0]
    assert st.sq_size == 4 and st.cq_size == 4
    exps = [model.submit(0, _qm_desc(mem, flags=(1 << qm.FLAG_IRQ) if i == 1 else 0))
            for i in range(3)]
    assert [e.sq_index for e in exps] == [0, 1, 2]
    with pytest.raises(RuntimeError):
        model.submit(0, _qm_desc(mem))       # size - 1 descriptors outstanding at most
    for index in (2, 0):
        rec = qm.HceCompletion(tag=0x1234, opcode=1, status=0, phase=1, queue=0,
                               sq_index=index, out_bytes=32)
        assert model.observe(0, rec)[1] == []
    assert not st.irq_pending
    rec = qm.HceCompletion(tag=0x1234, opcode=1, status=0, phase=1, queue=0, sq_index=1,
                           out_bytes=32)
    assert model.observe(0, rec)[1] == [] and st.irq_pending
    assert model.all_done()
    _, errs = model.observe(0, rec)
    assert any("no outstanding descriptor" in e for e in errs)
    phases = [model.expected_phase(0, n) for n in range(10)]
    assert phases == [1, 1, 1, 1, 0, 0, 0, 0, 1, 1]
    # Wrong fields are reported.
    model, mem = _qm()
    model.submit(0, _qm_desc(mem))
    _, errs = model.observe(0, qm.HceCompletion(tag=0x1235, opcode=2, status=0x31, phase=0,
                                                queue=1, sq_index=0, out_bytes=31))
    assert len(errs) == 6


def test_qm_error_irq_halt_and_restart():
    model, mem = _qm()
    model.configure_queue(0, 0x10000, 3, 0x20000, 3, halt_on_err=True)
    st = model.queues[0]
    model.submit(0, _qm_desc(mem))
    model.submit(0, _qm_desc(mem, mode=0x07))
    for _ in range(3):
        model.submit(0, _qm_desc(mem))
    rec = qm.HceCompletion(tag=0x1234, opcode=1, status=qm.ST_BAD_MODE, phase=1, queue=0,
                           sq_index=1, out_bytes=0)
    assert model.observe(0, rec)[1] == []
    assert st.halted and st.irq_pending and st.last_err_status == qm.ST_BAD_MODE
    held = model.halt_at(0, 3)
    assert [e.sq_index for e in held] == [3, 4] and set(st.outstanding) == {0, 2}
    model.restart(0, held)
    assert not st.halted and set(st.outstanding) == {0, 2, 3, 4}


@pytest.mark.parametrize("halt_on_err", [False, True])
def test_qm_record_lost_halts(halt_on_err):
    """Programming guide, "Failed completion record": a failed record write halts its queue
    whatever HALT_ON_ERR says, sets LAST_ERR and the queue's interrupt, and CQ_TAIL moves on."""
    model, mem = _qm()
    model.configure_queue(0, 0x10000, 3, 0x20000, 3, halt_on_err=halt_on_err)
    st = model.queues[0]
    for _ in range(3):
        model.submit(0, _qm_desc(mem))
    exp = model.record_lost(0, 0, qm.ST_CPL_SLVERR)
    assert exp.sq_index == 0 and st.cq_written == 1
    assert st.halted, f"HALT_ON_ERR={int(halt_on_err)}: queue not halted by a lost record"
    assert st.irq_pending and st.last_err_status == qm.ST_CPL_SLVERR
    held = model.halt_at(0, 1)
    assert [e.sq_index for e in held] == [1, 2] and not st.outstanding
    model.restart(0, held)
    assert not st.halted and set(st.outstanding) == {1, 2}
