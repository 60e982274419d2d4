"""Base of the multi-part session tests at the top level: sessions as software runs them, and
their one-shot results from independent libraries.

A session is a list of parts on one context slot and one queue (OP_INIT, OP_UPDATE ...,
OP_FINAL, OP_SQUEEZE ...). The queue model of these tests (tc_ctx_model) predicts each part's
record and output with the context model; in addition every session's output, the bytes of
its FINAL and SQUEEZE parts in order, is checked against one long output of the same mode over
the concatenation of its messages (programming model, "Multi-part sessions": the result of a
session equals the one-shot result, and the output drawn by its FINAL and SQUEEZE parts one
long output cut at the same places), computed with hashlib (SHA-2, SHA-3, SHAKE), pycryptodome
(cSHAKE, KMAC), the standard library's hmac (HMAC) and the openssl command line (KMACXOF and
KMAC outside pycryptodome's limits). Where no library covers a case (a KMAC key under 4
bytes), the session is counted as unchecked and the report says so.
"""

import hmac
import subprocess

import hce_ctx_model as cm
import hce_queue_model as qm
from hce_digest_scoreboard import independent_output
from tc_chain_base import HceSeqTestBase

OP_CLEAR = cm.OP_CLEAR
FLAG_HMAC = cm.FLAG_HMAC
XOF_DEFAULT = {qm.MODE_SHAKE128: 32, qm.MODE_SHAKE256: 64, qm.MODE_CSHAKE128: 32,
               qm.MODE_CSHAKE256: 64, qm.MODE_KMAC128: 32, qm.MODE_KMAC256: 64,
               qm.MODE_KMACXOF128: 32, qm.MODE_KMACXOF256: 64}
KMAC_NAMES = {qm.MODE_KMAC128: ("KMAC128", False), qm.MODE_KMAC256: ("KMAC256", False),
              qm.MODE_KMACXOF128: ("KMAC128", True), qm.MODE_KMACXOF256: ("KMAC256", True)}
# Key policy (doc/keys.rst, "Policy"): every HMAC and KMAC mode, every queue.
POLICY_ALL = 0x3F | (0xF << 16) | (0xFF << 24)


def openssl_kmac(mode, key, msg, out_len, s_str):
    """KMAC or KMACXOF from the openssl command line (keys of 4 bytes and more)."""
    name, xof = KMAC_NAMES[mode]
    args = ["openssl", "mac", "-macopt", f"hexkey:{key.hex()}", "-macopt", f"size:{out_len}"]
    if s_str:
        args += ["-macopt", f"hexcustom:{s_str.hex()}"]
    if xof:
        args += ["-macopt", "xof:1"]
    out = subprocess.run(args + [name], input=msg, capture_output=True, check=True)
    return bytes.fromhex(out.stdout.decode().strip())


def oneshot(mode, msg, out_len, n_str=b"", s_str=b"", key=None, hmac_session=False):
    """The one-shot output of `mode` over msg (out_len bytes; 0: the mode's default), or None
    where no independent implementation covers the case."""
    if hmac_session:
        d = hmac.new(key, msg, qm.HASHLIB_NAMES[mode]).digest()
        return d[:out_len or len(d)]
    if mode in qm.KMAC_MODES:
        n = out_len or XOF_DEFAULT[mode]
        if len(key) < 4:
            return None
        return openssl_kmac(mode, key, msg, n, s_str)
    if mode in qm.XOF_MODES:
        out_len = out_len or XOF_DEFAULT[mode]
    return independent_output(qm.OP_HASH, mode, msg, out_len, n_str, s_str)


class HceCtxSession:
    """One session: its slot, queue, mode, strings, key and the parts as written."""

    def __init__(self, slot, queue, mode, n_str=b"", s_str=b"", key_slot=None, key=None,
                 hmac_session=False):
        self.slot = slot
        self.queue = queue
        self.mode = mode
        self.n_str = n_str
        self.s_str = s_str
        self.key_slot = key_slot
        self.key = key
        self.hmac = hmac_session
        self.parts = []          # descriptors in order
        self.message = b""
        self.out_lens = []       # olen of each FINAL and SQUEEZE part

    def part(self, gen, opcode, msg=b"", out_len=0, flags=0):
        keyed = opcode == qm.OP_INIT and (self.mode in qm.KMAC_MODES or self.hmac)
        if opcode == qm.OP_INIT and self.hmac:
            flags |= 1 << FLAG_HMAC
        desc = gen.session_part(opcode, self.mode, self.slot, msg, out_len, flags,
                                self.key_slot if keyed else 0, self.n_str, self.s_str)
        if opcode in (qm.OP_INIT, qm.OP_UPDATE, qm.OP_FINAL):
            self.message += bytes(msg)
        if opcode in (qm.OP_FINAL, qm.OP_SQUEEZE):
            self.out_lens.append(out_len or qm.DIGEST_BYTES[self.mode])
        self.parts.append(desc)
        return desc


class HceCtxTestBase(HceSeqTestBase):
    """Session bookkeeping and the one-shot check."""

    def new_session(self, slot, queue, mode, **kwargs):
        return HceCtxSession(slot, queue, mode, **kwargs)

    def random_strings(self, mode):
        """N and S for an OP_INIT of cSHAKE (N, S), KMAC and KMACXOF (S only)."""
        rng = self.env.rng
        if mode in qm.KMAC_MODES:
            return b"", rng.randbytes(rng.choice([0, 1, 8, rng.randint(0, 100)]))
        if mode in qm.CSHAKE_MODES:
            return (rng.randbytes(rng.choice([0, 0, 1, 4, rng.randint(0, 30)])),
                    rng.randbytes(rng.choice([0, 1, 8, rng.randint(0, 120)])))
        return b"", b""

    def check_session(self, ses):
        """The session's FINAL and SQUEEZE outputs (read from their buffers) against one long
        one-shot output. Returns True (checked), False (mismatch) or None (no library)."""
        mem = self.env.mem
        outs = [d for d in ses.parts if d.opcode in (qm.OP_FINAL, qm.OP_SQUEEZE)]
        total = sum(ses.out_lens)
        if ses.mode in qm.XOF_MODES:
            # KMACXOF and the XOFs: one long output cut at the parts' places. KMAC (not XOF)
            # has L in its padding, so it has no SQUEEZE parts and one output.
            want = oneshot(ses.mode, ses.message, total, ses.n_str, ses.s_str, ses.key)
        else:
            want = oneshot(ses.mode, ses.message, ses.out_lens[0], ses.n_str, ses.s_str,
                           ses.key, ses.hmac)
        if want is None:
            return None
        got = b"".join(mem.read(d.dst_addr, n) for d, n in zip(outs, ses.out_lens))
        if got != want:
            self.fail(f"session slot {ses.slot} q{ses.queue} {qm.MODE_NAMES[ses.mode]} over "
                      f"{len(ses.message)} bytes in {len(ses.parts)} parts: output "
                      f"{got.hex()[:96]}..., one-shot {want.hex()[:96]}...")
            return False
        return True

    def check_sessions(self, sessions):
        checked = unchecked = 0
        for ses in sessions:
            res = self.check_session(ses)
            if res is None:
                unchecked += 1
            elif res:
                checked += 1
        return checked, unchecked
