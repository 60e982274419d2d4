"""Digest scoreboard: every output buffer checked against hashlib, apart from the queue model.

At submission the scoreboard keeps its own copy of the message (and of N and S for cSHAKE) and
computes the expected output with hashlib (SHA-2, SHA-3, SHAKE; FIPS 180-4 and FIPS 202) or
pycryptodome (cSHAKE, NIST SP 800-185 section 3). When the design writes a record with status
ST_OK, the output buffer must hold exactly those bytes, out_bytes must be their count, and the
guard bytes on both sides of the buffer must be untouched. It shares no code with the queue
model, so a fault common to both cannot hide.
"""

import hashlib
import hmac

from pyuvm import uvm_component

from hce_tb_memory import GUARD_BYTES, GUARD_FILL

# Mode encodings of the shared package (mode_e), typed again so that this check stands alone.
_HASHLIB = {0x00: "sha224", 0x01: "sha256", 0x02: "sha384", 0x03: "sha512",
            0x04: "sha512_224", 0x05: "sha512_256", 0x08: "sha3_224", 0x09: "sha3_256",
            0x0A: "sha3_384", 0x0B: "sha3_512"}
_SHAKE = {0x0C: 128, 0x0D: 256}
_CSHAKE = {0x0E: 128, 0x0F: 256}
_KMAC = {0x10: (128, False), 0x11: (256, False), 0x12: (128, True), 0x13: (256, True)}
_XOF_DEFAULT = {128: 32, 256: 64}
_OP_HASH = 0x01
_OP_MAC = 0x02
_ST_OK = 0x00


def independent_output(opcode, mode, msg, out_len, n_str=b"", s_str=b"", key=None):
    """Expected output bytes from the libraries alone, or None where none covers the case."""
    if opcode == _OP_HASH:
        if mode in _HASHLIB:
            d = hashlib.new(_HASHLIB[mode], msg).digest()
            return d[:out_len or len(d)]
        if mode in _SHAKE:
            n = out_len or _XOF_DEFAULT[_SHAKE[mode]]
            h = hashlib.shake_128(msg) if _SHAKE[mode] == 128 else hashlib.shake_256(msg)
            return h.digest(n)
        if mode in _CSHAKE:
            from Crypto.Hash import cSHAKE128, cSHAKE256
            bits = _CSHAKE[mode]
            n = out_len or _XOF_DEFAULT[bits]
            if not n_str and not s_str:
                h = hashlib.shake_128(msg) if bits == 128 else hashlib.shake_256(msg)
                return h.digest(n)
            mod = cSHAKE128 if bits == 128 else cSHAKE256
            return mod._new(msg, s_str, n_str).read(n)
    if opcode == _OP_MAC and key is not None:
        if mode in _HASHLIB and mode < 0x08:
            d = hmac.new(key, msg, _HASHLIB[mode]).digest()
            return d[:out_len or len(d)]
        if mode in _KMAC:
            bits, xof = _KMAC[mode]
            n = out_len or _XOF_DEFAULT[bits]
            # pycryptodome's floors: keys of 16 (KMAC128) or 32 (KMAC256) bytes, tags of 8.
            if xof or len(key) < (16 if bits == 128 else 32) or n < 8 or n_str != b"KMAC":
                return None
            from Crypto.Hash import KMAC128, KMAC256
            mod = KMAC128 if bits == 128 else KMAC256
            return mod.new(key=key, data=msg, mac_len=n, custom=s_str).digest()
    return None


class HceDigestScoreboard(uvm_component):
    """Checks output buffers of successful jobs."""

    def build_phase(self):
        self.mem = None
        self.keys = {}
        self.jobs = {}
        self.reused = {}              # (queue, sq_index) -> [(desc, expected)] behind jobs[]
        self.errors = []
        self.checked = 0
        self.unchecked = 0

    def register(self, q, index, desc):
        """Called when software writes the descriptor: snapshot the inputs, compute the output."""
        msg = self.mem.read(desc.src_addr, desc.src_len) if desc.src_len else b""
        cust = b""
        if desc.mode in _CSHAKE or desc.mode in _KMAC:
            cust = self.mem.read(desc.cust_addr, desc.n_len + desc.s_len)
        n_str, s_str = cust[:desc.n_len], cust[desc.n_len:]
        if desc.mode in _KMAC:
            n_str = b"KMAC"   # KMAC's function name (NIST SP 800-185 section 4.3)
        key = self.keys.get(desc.key_slot) if desc.opcode == _OP_MAC else None
        expected = independent_output(desc.opcode, desc.mode, msg, desc.out_len, n_str, s_str,
                                      key)
        if (q, index) in self.jobs:
            # The ring position was reused before the earlier job's record (the queue model's
            # `reuse`): its jobs are told apart by tag.
            self.reused.setdefault((q, index), []).append((desc, expected))
        else:
            self.jobs[(q, index)] = (desc, expected)

    def forget_all(self):
        self.jobs.clear()
        self.reused.clear()

    def check(self, q, rec, test_name):
        job = self.jobs.pop((q, rec.sq_index), None)
        later = self.reused.pop((q, rec.sq_index), [])
        if later:
            waiting = [job] + later
            job = next((j for j in waiting if j[0].tag == rec.tag), waiting[0])
            waiting.remove(job)
            self.jobs[(q, rec.sq_index)] = waiting[0]
            if waiting[1:]:
                self.reused[(q, rec.sq_index)] = waiting[1:]
        if job is None or rec.status != _ST_OK:
            return
        desc, expected = job
        if expected is None:
            self.unchecked += 1
            return
        got = self.mem.read(desc.dst_addr, len(expected))
        where = f"{test_name}: q={q} sq_index={rec.sq_index} {desc.describe()}"
        if got != expected:
            self.errors.append(f"{where}: output {got.hex()} expected {expected.hex()}")
        if rec.out_bytes != len(expected):
            self.errors.append(f"{where}: out_bytes {rec.out_bytes} expected {len(expected)}")
        before = self.mem.read(desc.dst_addr - GUARD_BYTES, GUARD_BYTES)
        after = self.mem.read(desc.dst_addr + len(expected), GUARD_BYTES)
        if before != bytes([GUARD_FILL]) * GUARD_BYTES or \
                after != bytes([GUARD_FILL]) * GUARD_BYTES:
            self.errors.append(f"{where}: bytes next to the output buffer were overwritten")
        self.checked += 1
