"""Checks of the key store reference model (hce_key_model) against its specification.

Expected values: HMAC from cryptography, the standard library's hmac and the openssl command
line; KMAC and KMACXOF from pycryptodome (keys of 16 bytes and more for KMAC128, 32 for
KMAC256, tags of 8 bytes and more) and from `openssl mac` (keys of 4 bytes and more); the
model's own sponge only for KMAC keys under 4 bytes. Statuses, refusals, load counts and
register values are typed in from the key store document (doc/keys.rst) and the CSR periphery
specification; the package encodings are parsed from rtl/pkg/hce_pkg.sv. Random cases use the
seed in HCE_SEED (default below) and print it. Run: .venv/bin/python -m pytest -q dv/model
"""

import hashlib
import hmac as std_hmac
import re
import shutil
import subprocess
from pathlib import Path

import pytest
from Crypto.Hash import KMAC128, KMAC256
from cryptography.hazmat.primitives import hashes
from cryptography.hazmat.primitives import hmac as c_hmac

from model import hce_hash_model as hm
from model import hce_key_model as km
from model import hce_queue_model as qm
from model.test_ras_model import pkg_enum, pkg_text

ROOT = Path(__file__).resolve().parents[2]
SEED = 20261219               # default; HCE_SEED overrides it (dv/model/conftest.py)
WATCHDOG_SECONDS = 30
DC = qm.CFG_DATACENTER_ROT
SB = qm.CFG_SECURE_BOOT
ALL_QUEUES = 0xFF

pytestmark = pytest.mark.usefixtures("watchdog")

HMAC_MODES = hm.SHA2_MODES
CRYPTO_HASH = {hm.MODE_SHA224: hashes.SHA224, hm.MODE_SHA256: hashes.SHA256,
               hm.MODE_SHA384: hashes.SHA384, hm.MODE_SHA512: hashes.SHA512,
               hm.MODE_SHA512_224: hashes.SHA512_224, hm.MODE_SHA512_256: hashes.SHA512_256}
OPENSSL_DIGEST = {hm.MODE_SHA224: "SHA2-224", hm.MODE_SHA256: "SHA2-256",
                  hm.MODE_SHA384: "SHA2-384", hm.MODE_SHA512: "SHA2-512",
                  hm.MODE_SHA512_224: "SHA2-512/224", hm.MODE_SHA512_256: "SHA2-512/256"}
KMACXOF = (hm.MODE_KMACXOF128, hm.MODE_KMACXOF256)


# ------------------------------------------------------------------------------------------
# Independent implementations
# ------------------------------------------------------------------------------------------
def need_openssl():
    if shutil.which("openssl") is None:
        pytest.fail("the openssl command line is needed and is not on PATH")


def openssl_hmac(mode, key, msg):
    need_openssl()
    cmd = ["openssl", "mac", "-digest", OPENSSL_DIGEST[mode], "-macopt",
           "hexkey:" + key.hex(), "HMAC"]
    out = subprocess.run(cmd, input=msg, capture_output=True, check=True).stdout
    return bytes.fromhex(out.decode("ascii").strip())


def openssl_kmac(mode, key, msg, nbytes, custom):
    need_openssl()
    cmd = ["openssl", "mac", "-macopt", "hexkey:" + key.hex(), "-macopt", f"size:{nbytes}"]
    if custom:
        cmd += ["-macopt", "hexcustom:" + custom.hex()]
    if mode in KMACXOF:
        cmd += ["-macopt", "xof:1"]
    cmd.append(f"KMAC{hm.mode_strength(mode)}")
    out = subprocess.run(cmd, input=msg, capture_output=True, check=True).stdout
    return bytes.fromhex(out.decode("ascii").strip())


def crypto_hmac(mode, key, msg):
    h = c_hmac.HMAC(key, CRYPTO_HASH[mode]())
    h.update(msg)
    return h.finalize()


def stdlib_hmac(mode, key, msg):
    return std_hmac.new(key, msg, lambda: hashlib.new(hm.HASHLIB_NAMES[mode])).digest()


def loaded_store(cfg, slot, key, policy, via_csr=False):
    store = km.KeyStoreModel(cfg)
    if via_csr:
        csr_load(store, slot, key, policy)
    else:
        opn = store.load(slot, key, policy)
        assert opn.done and opn.reason == km.KEY_REF_NONE
    return store


def csr_load(store, slot, key, policy, op=km.KEY_OP_LOAD):
    raw = bytes(key).ljust(64, b"\0")
    for i in range(km.KEY_CSR_WORDS):
        assert store.csr_write(km.KEY_DATA0 + 4 * i, int.from_bytes(raw[4 * i:4 * i + 4],
                                                                     "little")) == km.RESP_OKAY
    assert store.csr_write(km.KEY_LEN, len(key)) == km.RESP_OKAY
    assert store.csr_write(km.KEY_POLICY, policy) == km.RESP_OKAY
    return store.csr_write(km.KEY_CMD, (op << 8) | slot)


# ------------------------------------------------------------------------------------------
# MAC results
# ------------------------------------------------------------------------------------------
@pytest.mark.parametrize("via_csr", [False, True], ids=["port", "csr"])
@pytest.mark.parametrize("mode", HMAC_MODES, ids=lambda m: hm.MODE_NAMES[m])
def test_hmac_results(rng, mode, via_csr):
    """HMAC through a slot equals cryptography, hmac and openssl, keys 0 to 64 bytes, loaded
    over the port or the CSRs, with truncated tags."""
    for klen in (0, 1, 31, 32, 63, 64, rng.randint(2, 62)):
        key = bytes(rng.getrandbits(8) for _ in range(klen))
        msg = bytes(rng.getrandbits(8) for _ in range(rng.choice((0, 1, 55, 64, 111, 300))))
        store = loaded_store(DC, 5, key, km.policy_word(hmac_modes=(mode,)), via_csr)
        full = crypto_hmac(mode, key, msg)
        assert full == stdlib_hmac(mode, key, msg) == openssl_hmac(mode, key, msg)
        out_len = rng.choice((0, 1, hm.digest_bytes(mode)))
        res, _ = km.mac_job(store, 0, 5, mode, 3, msg, out_len)
        assert res.status == km.ST_OK
        assert res.data == full[:out_len or hm.digest_bytes(mode)]


def test_long_hmac_keys_served_by_their_hash(rng):
    """Keys longer than the block: loading H(K) gives the FIPS 198-1 MAC of K (cryptography
    hashes K itself); keys of 65 to 128 bytes cannot be loaded (the specification's limit)."""
    for mode in HMAC_MODES:
        block = hm.block_bytes(mode)
        key = bytes(rng.getrandbits(8) for _ in range(block + rng.randint(1, 40)))
        msg = bytes(rng.getrandbits(8) for _ in range(77))
        hk = hashlib.new(hm.HASHLIB_NAMES[mode], key).digest()
        store = loaded_store(DC, 0, hk, km.policy_word(hmac_modes=(mode,)))
        res, _ = km.mac_job(store, 1, 0, mode, 0, msg)
        assert res.data == crypto_hmac(mode, key, msg)
    store = km.KeyStoreModel(DC)
    for klen in (65, 100, 128):
        opn = store.load(2, bytes(klen), km.policy_word(hmac_modes=(hm.MODE_SHA512,)))
        assert opn.reason == km.KEY_REF_LENGTH and not store.slots[2].valid


@pytest.mark.parametrize("mode", hm.KMAC_MODES, ids=lambda m: hm.MODE_NAMES[m])
def test_kmac_results(rng, mode):
    """KMAC and KMACXOF through a slot equal pycryptodome and openssl mac; keys under 4 bytes
    use the model's sponge (no independent implementation takes them)."""
    lib = KMAC128 if hm.mode_strength(mode) == 128 else KMAC256
    floor = 16 if hm.mode_strength(mode) == 128 else 32
    for klen in (0, 3, 4, 15, floor, 64, rng.randint(5, 63)):
        key = bytes(rng.getrandbits(8) for _ in range(klen))
        msg = bytes(rng.getrandbits(8) for _ in range(rng.choice((0, 1, 135, 168, 500))))
        custom = bytes(rng.getrandbits(8) for _ in range(rng.choice((0, 5, 40))))
        nbytes = rng.choice((8, 32, 64, 200))
        store = loaded_store(DC, 9, key, km.policy_word(kmac_modes=(mode,)))
        res, _ = km.mac_job(store, 2, 9, mode, 7, msg, nbytes, custom)
        assert res.status == km.ST_OK and len(res.data) == nbytes
        if klen >= 4:
            assert res.data == openssl_kmac(mode, key, msg, nbytes, custom)
        if klen >= floor and mode not in KMACXOF:
            h = lib.new(key=key, mac_len=nbytes, custom=custom)
            h.update(msg)
            assert res.data == h.digest()


def test_kmac_with_function_name_refused():
    """A KMAC job with n_len not zero ends with ST_BAD_FIELD and never asks for the key."""
    store = loaded_store(DC, 1, b"k" * 32, km.policy_word(kmac_modes=hm.KMAC_MODES))
    for mode in hm.KMAC_MODES:
        res, _ = km.mac_job(store, 0, 1, mode, 0, b"m", 32, n_len=4)
        assert (res.status, res.data) == (km.ST_BAD_FIELD, b"")
    assert store.ram_reads == 0 and not store.users


# ------------------------------------------------------------------------------------------
# Policy
# ------------------------------------------------------------------------------------------
def test_policy_refusals_read_nothing(rng):
    """A mode or queue outside the policy is ST_KEY_POLICY with no RAM read and no user."""
    key = b"\x5a" * 40
    for _ in range(200):
        allowed_modes = [m for m in km.KEYED_MODES if rng.random() < 0.5]
        queues = rng.getrandbits(8)
        store = loaded_store(DC, 4, key, km.policy_word(
            hmac_modes=[m for m in allowed_modes if m in HMAC_MODES],
            kmac_modes=[m for m in allowed_modes if m in hm.KMAC_MODES], queues=queues))
        mode, queue = rng.choice(km.KEYED_MODES), rng.randrange(8)
        status, got = store.request(0, 4, mode, queue)
        ok = mode in allowed_modes and (queues >> queue) & 1
        assert status == (km.ST_OK if ok else km.ST_KEY_POLICY)
        assert store.ram_reads == (5 if ok else 0)          # ceil(40 / 8) words
        assert got == (key if ok else b"")
        assert (0 in store.users) == bool(ok)


def test_policy_word_layout_and_stored_bits():
    """Bit m of bits 19:0 is mode m; reserved bits and unkeyed modes are stored as zero."""
    word = km.policy_word(hmac_modes=(hm.MODE_SHA256,), kmac_modes=(hm.MODE_KMAC256,),
                          queues=0x81)
    assert word == (1 << 1) | (1 << 0x11) | (0x81 << 24)
    assert km.policy_field(word, "hmac") == 0b10 and km.policy_field(word, "kmac") == 0b10
    assert km.policy_field(word, "queues") == 0x81
    store = km.KeyStoreModel(DC)
    store.load(0, b"k", 0xFFFFFFFF)
    assert store.slots[0].policy == 0xFF0F003F
    assert store.request(0, 0, hm.MODE_SHA3_256, 0)[0] == km.ST_KEY_POLICY
    small = km.KeyStoreModel(SB)                          # queue bits of absent queues
    small.load(1, b"k", 0xFFFFFFFF)
    assert small.slots[1].policy == 0x030F003F


def test_empty_slot():
    store = km.KeyStoreModel(SB)
    assert store.request(0, 1, hm.MODE_SHA256, 0) == (km.ST_KEY_EMPTY, b"")
    res, _ = km.mac_job(store, 0, 1, hm.MODE_SHA256, 0, b"x")
    assert res.status == km.ST_KEY_EMPTY and store.ram_reads == 0
    res, _ = km.mac_job(store, 0, 2, hm.MODE_SHA256, 0, b"x")   # slot 2 absent at Secure-boot
    assert res.status == km.ST_BAD_FIELD


# ------------------------------------------------------------------------------------------
# Zeroization
# ------------------------------------------------------------------------------------------
@pytest.mark.parametrize("point", km.ZEROIZE_POINTS)
@pytest.mark.parametrize("mode", (hm.MODE_SHA384, hm.MODE_KMACXOF256),
                         ids=lambda m: hm.MODE_NAMES[m])
def test_zeroize_outcomes(rng, mode, point):
    """All or nothing: before the release point the job ends ST_KEY_ZEROIZED with no output;
    queued jobs find the slot empty; after the release point the whole output is written."""
    key = bytes(rng.getrandbits(8) for _ in range(48))
    pol = km.policy_word(hmac_modes=(hm.MODE_SHA384,), kmac_modes=(hm.MODE_KMACXOF256,))
    store = loaded_store(DC, 7, key, pol)
    gen0 = store.gen(7)
    msg = bytes(rng.getrandbits(8) for _ in range(200))
    res, opn = km.mac_job(store, 3, 7, mode, 2, msg, 48)
    expected = {"none": (km.ST_OK, res.data), "queued": (km.ST_KEY_EMPTY, b""),
                "before_request": (km.ST_KEY_EMPTY, b""), "after_release": (km.ST_OK, res.data)}
    store = loaded_store(DC, 7, key, pol)
    got, opn = km.mac_job(store, 3, 7, mode, 2, msg, 48, zeroize_at=point)
    assert (got.status, got.data) == expected.get(point, (km.ST_KEY_ZEROIZED, b""))
    if point != "none":
        assert opn.done and opn.reason == km.KEY_REF_NONE
        assert not store.slots[7].valid and store.gen(7) == gen0 + 1
        assert store.key_copies(key) == [] and not store.users
        assert opn.killed == (() if point in ("queued", "before_request", "after_release")
                              else (3,))


def test_zeroize_waits_for_released_users():
    """A zeroization ends the unreleased users at once and completes only after every user
    of the slot (released ones too) has ended; other slots are served meanwhile."""
    store = km.KeyStoreModel(DC)
    pol = km.policy_word(hmac_modes=HMAC_MODES)
    store.load(3, b"a" * 20, pol)
    store.load(4, b"b" * 20, pol)
    for engine in (0, 1, 2):
        assert store.request(engine, 3, hm.MODE_SHA256, 0)[0] == km.ST_OK
    store.release(1)
    opn = store.zeroize(3)
    assert opn.killed == (0, 2) and not opn.done
    assert store.request(3, 3, hm.MODE_SHA256, 0)[0] == km.ST_KEY_EMPTY   # closing
    assert store.request(3, 4, hm.MODE_SHA256, 0)[0] == km.ST_OK          # other slot
    assert store.load(5, b"c", pol) is None                            # port: not taken
    assert store.load(5, b"c", pol, from_csr=True).reason == km.KEY_REF_BUSY
    assert store.end(0) == km.ST_KEY_ZEROIZED
    assert store.abort(2) == km.ST_ABORTED
    assert not opn.done
    assert store.end(1) == km.ST_OK                                   # released: completes
    assert opn.done and not store.slots[3].valid and store.slots[4].valid


def test_reload_racing_users_and_queued_jobs():
    """A LOAD of a slot in use ends its unreleased users; a job whose request comes while the
    slot closes finds it empty; one after the load gets the new key."""
    store = km.KeyStoreModel(DC)
    pol = km.policy_word(hmac_modes=(hm.MODE_SHA256,))
    store.load(2, b"old", pol)
    assert store.request(0, 2, hm.MODE_SHA256, 1) == (km.ST_OK, b"old")
    opn = store.load(2, b"new key", pol)
    assert store.request(1, 2, hm.MODE_SHA256, 1)[0] == km.ST_KEY_EMPTY
    assert store.end(0) == km.ST_KEY_ZEROIZED and opn.done
    assert store.request(1, 2, hm.MODE_SHA256, 1) == (km.ST_OK, b"new key")
    assert store.gen(2) == 2 and store.key_copies(b"old") == []


def test_random_events_never_deadlock(rng):
    """Random loads, zeroizations, requests, releases, ends and aborts on four engines: once
    every engine has ended, no operation is pending and no user remains; every status is one
    the document allows; each taken operation advanced its slot's count once."""
    for _ in range(300):
        store = km.KeyStoreModel(DC)
        pol = km.policy_word(hmac_modes=HMAC_MODES, kmac_modes=hm.KMAC_MODES)
        counts = [0] * 4
        for _ in range(40):
            ev, engine, slot = rng.randrange(6), rng.randrange(4), rng.randrange(4)
            if ev == 0:
                opn = store.load(slot, bytes([slot]) * 8, pol)
            elif ev == 1:
                opn = store.zeroize(slot)
            else:
                opn = None
            if opn is not None and opn.reason == km.KEY_REF_NONE:
                counts[slot] += 1
            if ev == 2 and engine not in store.users:
                st, _ = store.request(engine, slot, hm.MODE_SHA256, 0)
                assert st in (km.ST_OK, km.ST_KEY_EMPTY)
            elif ev == 3:
                store.release(engine)
            elif ev == 4:
                assert store.end(engine) in (km.ST_OK, km.ST_KEY_ZEROIZED)
            elif ev == 5:
                store.abort(engine)
        for engine in range(4):
            store.end(engine)
        assert store.pending is None and not store.users
        assert [store.gen(s) for s in range(4)] == counts


# ------------------------------------------------------------------------------------------
# Lock, load count, reset
# ------------------------------------------------------------------------------------------
def test_lock_rules():
    store = km.KeyStoreModel(DC)
    pol = km.policy_word(hmac_modes=(hm.MODE_SHA256,))
    assert store.load(1, b"boot key", pol, lock=True).done
    assert store.load(1, b"other", pol).reason == km.KEY_REF_LOCKED
    assert store.zeroize(1, from_csr=True).reason == km.KEY_REF_LOCKED
    assert store.request(0, 1, hm.MODE_SHA256, 0) == (km.ST_OK, b"boot key")
    store.end(0)
    assert store.gen(1) == 1
    assert store.zeroize(1).done                          # the load port may revoke it
    assert store.slots[1].locked and not store.slots[1].valid and store.gen(1) == 2
    assert store.load(1, b"again", pol).reason == km.KEY_REF_LOCKED
    assert store.lock(6).done and store.load(6, b"x", pol).reason == km.KEY_REF_LOCKED
    assert store.gen(6) == 0                              # LOCK does not count
    store.reset()
    assert not any(s.locked or s.valid or s.gen for s in store.slots)
    assert store.load(1, b"after reset", pol).done


def test_refusal_order():
    store = km.KeyStoreModel(SB)
    assert store.load(2, b"k", 0).reason == km.KEY_REF_SLOT
    assert store.load(0, bytes(65), 0).reason == km.KEY_REF_LENGTH
    assert store.load(0, b"k", 0, from_csr=True, csr_key_off=True).reason == \
        km.KEY_REF_CSR_OFF
    assert store.lock(0, from_csr=True, csr_key_off=True).reason == km.KEY_REF_CSR_OFF
    assert store.zeroize(0, from_csr=True, csr_key_off=True).done
    assert store.gen(0) == 1
    store.csr_key_off = True                              # CFG_LOCK.KEY_CSR
    assert store.csr_write(km.KEY_DATA0, 1) == km.RESP_SLVERR
    assert store.csr_write(km.KEY_POLICY, 1) == km.RESP_SLVERR
    assert store.csr_write(km.KEY_CMD, km.KEY_OP_LOCK << 8) == km.RESP_OKAY
    assert store.csr_status["refused"] and store.csr_status["reason"] == km.KEY_REF_CSR_OFF
    assert store.csr_write(km.KEY_CMD, km.KEY_OP_ZEROIZE << 8) == km.RESP_OKAY
    assert store.gen(0) == 2


def test_load_count_wraps_and_resets():
    store = km.KeyStoreModel(SB)
    for _ in range((1 << km.KEY_GEN_W) + 3):
        store.zeroize(1)
    assert store.gen(1) == 3 and store.gen(0) == 0
    store.reset()
    assert store.gen(1) == 0


def test_hold_checks_the_session_count():
    store = km.KeyStoreModel(DC)
    store.load(0, b"kmac key", km.policy_word(kmac_modes=(hm.MODE_KMAC128,)))
    gen = store.gen(0)
    assert store.request(0, 0, hm.MODE_KMAC128, 0, km.KEY_USE_HOLD, gen) == (km.ST_OK, b"")
    assert store.ram_reads == 0
    opn = store.zeroize(0)
    assert opn.killed == (0,) and store.end(0) == km.ST_KEY_ZEROIZED and opn.done
    store.load(0, b"kmac key", km.policy_word(kmac_modes=(hm.MODE_KMAC128,)))
    assert store.request(1, 0, hm.MODE_KMAC128, 0, km.KEY_USE_HOLD, gen)[0] == \
        km.ST_KEY_CHANGED


def test_engine_reset_reports_the_operation_in_flight():
    store = km.KeyStoreModel(DC)
    pol = km.policy_word(hmac_modes=(hm.MODE_SHA256,))
    store.load(2, b"first", pol)
    assert store.request(0, 2, hm.MODE_SHA256, 0)[0] == km.ST_OK
    store.users[0].released = True                        # past its release point: waits
    opn = store.load(2, b"second", pol, from_csr=True)
    assert not opn.done and store.pending is opn
    assert store.engine_reset() is opn
    assert opn.reason == km.KEY_REF_RESET and not opn.done and store.pending is None
    assert not any(s.valid or s.locked for s in store.slots) and not store.users
    st = store.csr_status
    assert st["refused"] and st["reason"] == km.KEY_REF_RESET and st["slot"] == 2
    assert not st["busy"]
    assert store.engine_reset() is None
    assert store.load(2, b"again", pol).done


def test_bus_reset_zeroizes_every_slot():
    store = km.KeyStoreModel(DC)
    pol = km.policy_word(hmac_modes=(hm.MODE_SHA256,))
    for s in range(DC.num_keys):
        store.load(s, bytes([s + 1]) * 16, pol, lock=(s % 2 == 0))
    store.request(0, 3, hm.MODE_SHA256, 0)
    store.csr_write(km.KEY_DATA0, 0xDEADBEEF)
    store.bus_reset()
    assert all(not s.valid and not s.locked and s.gen == 2 for s in store.slots)
    assert not store.users and store.staging_bytes() == bytes(64)
    assert all(store.key_copies(bytes([s + 1]) * 16) == [] for s in range(DC.num_keys))


# ------------------------------------------------------------------------------------------
# ECC
# ------------------------------------------------------------------------------------------
def test_ecc_on_fetch():
    """A single-bit word is used corrected and reported; an uncorrectable one ends the job
    with ST_ECC_KEY and no user; words above the length are not read."""
    store = km.KeyStoreModel(DC)
    key = bytes(range(20))                                   # words 0 to 2
    store.load(6, key, km.policy_word(hmac_modes=(hm.MODE_SHA256,)))
    store.inject(6, 1, bits=1)
    store.inject(6, 5, bits=2)
    assert store.request(0, 6, hm.MODE_SHA256, 4) == (km.ST_OK, key)
    store.end(0)
    assert store.events == [km.ras_word(km.RAS_CLASS_CORR, 6 * 8 + 1, 4)]
    store.inject(6, 1, bits=1)                                # word 1 now has two flips
    assert store.request(0, 6, hm.MODE_SHA256, 4) == (km.ST_ECC_KEY, b"")
    assert 0 not in store.users
    assert store.events[-1] == km.ras_word(km.RAS_CLASS_UNCORR, 6 * 8 + 1, 4)
    assert store.events[-1] >> 27 == 5 and (store.events[-1] >> 24) & 7 == 2
    store.load(6, key, km.policy_word(hmac_modes=(hm.MODE_SHA256,)))
    assert store.request(0, 6, hm.MODE_SHA256, 4)[0] == km.ST_OK


# ------------------------------------------------------------------------------------------
# CSR path
# ------------------------------------------------------------------------------------------
def test_key_registers_read_zero(rng):
    """Every key register reads 0 for every AxPROT, before and after writes and loads;
    non-privileged or non-secure accesses answer SLVERR and write nothing."""
    store = km.KeyStoreModel(DC)
    key = bytes(rng.getrandbits(8) | 1 for _ in range(64))
    assert csr_load(store, 3, key, km.policy_word(hmac_modes=(hm.MODE_SHA512,))) == \
        km.RESP_OKAY
    for off in km.KEY_WRITE_ONLY:
        if off != km.KEY_CMD:
            store.csr_write(off, 0xFFFFFFFF)
        for prot in range(8):
            data, resp = store.csr_read(off, prot)
            assert data == 0
            ok = prot & km.AXPROT_PRIV and not prot & km.AXPROT_NONSEC
            assert resp == (km.RESP_OKAY if ok else km.RESP_SLVERR)
    store.csr_reset()
    for prot in (0, km.AXPROT_NONSEC, km.AXPROT_PRIV | km.AXPROT_NONSEC, 4):
        assert store.csr_write(km.KEY_DATA0, 0x12345678, prot) == km.RESP_SLVERR
        assert store.csr_write(km.KEY_CMD, 3, prot) == km.RESP_SLVERR
    assert store.staging_bytes() == bytes(64)
    assert store.csr_read(km.KEY_SLOT_VALID) == (1 << 3, km.RESP_OKAY)
    assert store.csr_write(km.KEY_SLOT_VALID, 0) == km.RESP_SLVERR
    assert store.csr_read(0x258) == (0, km.RESP_SLVERR)


def test_csr_load_clears_staging_and_reports():
    store = km.KeyStoreModel(DC)
    key = b"0123456789abcdef"
    pol = km.policy_word(hmac_modes=(hm.MODE_SHA256,))
    assert csr_load(store, 2, key, pol, op=km.KEY_OP_LOAD_LOCK) == km.RESP_OKAY
    assert store.staging_bytes() == bytes(64) and store.key_copies(key) == ["slot 2"]
    status, _ = store.csr_read(km.KEY_STATUS)
    assert status == (1 << 1) | (2 << 8)                      # DONE, slot 2
    assert store.csr_read(km.KEY_SLOT_LOCKED)[0] == 1 << 2
    assert csr_load(store, 2, key, pol) == km.RESP_OKAY       # taken, then refused: locked
    status, _ = store.csr_read(km.KEY_STATUS)
    assert (status >> 2) & 1 and (status >> 4) & 7 == km.KEY_REF_LOCKED
    store.csr_write(km.KEY_STATUS, 0b110)
    assert store.csr_read(km.KEY_STATUS)[0] & 0b110 == 0
    # A KEY_CMD while the previous operation waits for a user: SLVERR, staging kept.
    store.load(5, b"busy", pol)
    store.request(0, 5, hm.MODE_SHA256, 0)
    store.release(0)
    assert store.csr_write(km.KEY_CMD, (km.KEY_OP_ZEROIZE << 8) | 5) == km.RESP_OKAY
    assert store.csr_read(km.KEY_STATUS)[0] & 1 == 1           # BUSY
    store.csr_write(km.KEY_DATA0, 0xA5A5A5A5)
    assert store.csr_write(km.KEY_CMD, (km.KEY_OP_LOAD << 8) | 6) == km.RESP_SLVERR
    assert store.staging[0] == 0xA5A5A5A5
    assert store.end(0) == km.ST_OK
    assert store.csr_read(km.KEY_STATUS)[0] & 0b11 == 0b10      # DONE, not BUSY


# ------------------------------------------------------------------------------------------
# The model against the package and the document
# ------------------------------------------------------------------------------------------
def test_package_encodings():
    text = pkg_text()
    consts = dict(re.findall(r"localparam int unsigned (KEY_\w+) = (\d+);", text))
    for name in ("KEY_WORD_W", "KEY_SLOT_WORDS", "KEY_WORD_IDX_W", "KEY_MAX_BYTES",
                 "KEY_POLICY_W", "KEY_CSR_WORDS", "KEY_MODE_BITS", "KEY_GEN_W", "KEY_LEN_W"):
        assert int(consts[name]) == getattr(km, name), name
    for enum, prefix in (("key_op_e", "KEY_OP_"), ("key_refuse_e", "KEY_REF_")):
        values = pkg_enum(enum)
        assert values and values == {k: getattr(km, k) for k in values}, enum
        assert all(k.startswith(prefix) for k in values)
    use = re.search(r"typedef enum logic \{([^{}]*)\}\s*key_use_e;", text).group(1)
    assert {k: int(v) for k, v in re.findall(r"(KEY_USE_\w+)\s*=\s*1'b([01])", use)} == \
        {"KEY_USE_FETCH": km.KEY_USE_FETCH, "KEY_USE_HOLD": km.KEY_USE_HOLD}
    body = re.search(r"typedef struct packed \{([^{}]*)\}\s*key_policy_t;", text).group(1)
    names = re.findall(r"\]\s+(\w+);", body)
    assert names == ["queues", "rsvd20", "kmac", "rsvd6", "hmac"]
    low = 0
    for fname in reversed(names):
        assert km.POLICY_FIELDS[fname][0] == low
        low += km.POLICY_FIELDS[fname][1]
    assert low == km.KEY_POLICY_W
    assert pkg_enum("err_cause_e")["ERR_CAUSE_KEY_USE"] == 7


def test_document_register_table():
    """The CSR path table of doc/keys.rst names the model's offsets and access types."""
    text = (ROOT / "doc" / "keys.rst").read_text()
    rows = dict(re.findall(r"^(0x2[0-9A-F]{2}(?:\+4i)?)\s+(\w+)", text, re.M))
    assert rows == {"0x200+4i": "KEY_DATA", "0x240": "KEY_LEN", "0x244": "KEY_POLICY",
                    "0x248": "KEY_CMD", "0x24C": "KEY_STATUS", "0x250": "KEY_SLOT_VALID",
                    "0x254": "KEY_SLOT_LOCKED"}
    for name, off in (("KEY_LEN", km.KEY_LEN), ("KEY_POLICY", km.KEY_POLICY),
                      ("KEY_CMD", km.KEY_CMD), ("KEY_STATUS", km.KEY_STATUS),
                      ("KEY_SLOT_VALID", km.KEY_SLOT_VALID),
                      ("KEY_SLOT_LOCKED", km.KEY_SLOT_LOCKED)):
        assert f"0x{off:03X}" in rows and rows[f"0x{off:03X}"] == name
    assert "``KEY_REF_LENGTH``   LOAD or LOAD_LOCK with a length above 64" in text
