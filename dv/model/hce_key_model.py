"""Reference model of the Abacus-HCE key store: slots, policy, lock, load count, zeroization.

Written from the key store microarchitecture (doc/keys.rst: "Slot format", "Policy",
"Operations", "Key use", "Zeroization", "Reset", "CSR path") and the programming model's key
statuses. The model keeps per slot what the store keeps: the valid, closing and lock bits, the
length, the policy word, the load count (key_gen_t) and the eight SECDED words of the key, each
word as its value and the set of its flipped codeword bits (0 clean, 1 corrected, 2 or more
uncorrectable, as the code guarantees). Engines are users of a slot from an accepted key
request until their job ends; a zeroization or a load of the slot ends the users that have not
passed their release point (ST_KEY_ZEROIZED, no output) and waits for the others.

MAC results come from dv/model's engine job model (hce_hash_model.engine_job), which draws on
cryptography (HMAC), pycryptodome and the openssl command line (KMAC) and on the plain-Python
sponge only for KMAC keys under 4 bytes; dv/model/test_key_model.py checks them against those
libraries directly.

What the model does not decide: cycle timing. A test gives the order of events (a request, the
release point of the job, its end, an abort, an operation) and the model answers with the
statuses and the completion of each operation.
"""

from dataclasses import dataclass, field

try:  # imported as part of the dv.model package or with dv/model on the path
    from . import hce_hash_model as hm
    from . import hce_queue_model as qm
except ImportError:  # pragma: no cover
    import hce_hash_model as hm
    import hce_queue_model as qm

# ------------------------------------------------------------------------------------------
# Encodings of the shared package (hce_pkg, "Key store"); test_key_model.py compares them.
# ------------------------------------------------------------------------------------------
KEY_WORD_W = 64
KEY_SLOT_WORDS = 8
KEY_WORD_IDX_W = 3
KEY_MAX_BYTES = 64
KEY_POLICY_W = 32
KEY_CSR_WORDS = 16
KEY_MODE_BITS = 20
KEY_GEN_W = 16
KEY_LEN_W = 7

KEY_OP_LOAD = 0
KEY_OP_LOAD_LOCK = 1
KEY_OP_ZEROIZE = 2
KEY_OP_LOCK = 3

KEY_REF_NONE = 0
KEY_REF_LOCKED = 1
KEY_REF_SLOT = 2
KEY_REF_LENGTH = 3
KEY_REF_BUSY = 4
KEY_REF_CSR_OFF = 5
KEY_REF_RESET = 6

KEY_USE_FETCH = 0
KEY_USE_HOLD = 1

# Policy word fields: name -> (low bit, width), as key_policy_t.
POLICY_FIELDS = {"hmac": (0, 6), "rsvd6": (6, 10), "kmac": (16, 4), "rsvd20": (20, 4),
                 "queues": (24, 8)}
KEYED_MODES = hm.SHA2_MODES + hm.KMAC_MODES
POLICY_STORED_MASK = sum(1 << m for m in KEYED_MODES) | (0xFF << 24)

ST_OK = hm.ST_OK
ST_ECC_KEY = hm.ST_ECC_KEY
ST_KEY_POLICY = hm.ST_KEY_POLICY
ST_KEY_ZEROIZED = hm.ST_KEY_ZEROIZED
ST_KEY_EMPTY = hm.ST_KEY_EMPTY
ST_KEY_CHANGED = qm.ST_KEY_CHANGED
ST_BAD_FIELD = qm.ST_BAD_FIELD
ST_ABORTED = hm.ST_ABORTED

# RAS error word of a key store read (hce_pkg::ras_err_word_t): source 5, class 1 or 2.
RAS_SRC_KEY = 5
RAS_CLASS_CORR = 1
RAS_CLASS_UNCORR = 2

# ------------------------------------------------------------------------------------------
# CSR path (doc/keys.rst, "CSR path"): offsets in the key store range 0x200 to 0x2FF.
# ------------------------------------------------------------------------------------------
KEY_DATA0 = 0x200          # KEY_DATA0 .. KEY_DATA15 at 0x200 + 4 i: key bytes 4 i .. 4 i + 3
KEY_LEN = 0x240
KEY_POLICY = 0x244
KEY_CMD = 0x248
KEY_STATUS = 0x24C
KEY_SLOT_VALID = 0x250
KEY_SLOT_LOCKED = 0x254
KEY_WRITE_ONLY = tuple(KEY_DATA0 + 4 * i for i in range(KEY_CSR_WORDS)) + \
    (KEY_LEN, KEY_POLICY, KEY_CMD)
KEY_READ_ONLY = (KEY_STATUS, KEY_SLOT_VALID, KEY_SLOT_LOCKED)
AXPROT_PRIV = 1            # AxPROT[0]
AXPROT_NONSEC = 2          # AxPROT[1]
RESP_OKAY = 0
RESP_SLVERR = 2


def policy_word(hmac_modes=(), kmac_modes=(), queues=0xFF):
    """Policy word allowing HMAC with the given SHA-2 modes, the given KMAC modes and the
    queues of the mask (bit q: queue q)."""
    word = (queues & 0xFF) << 24
    for m in tuple(hmac_modes) + tuple(kmac_modes):
        assert m in KEYED_MODES, f"mode {m:#x} never uses a key"
        word |= 1 << m
    return word


def policy_field(word, name):
    low, width = POLICY_FIELDS[name]
    return (word >> low) & ((1 << width) - 1)


@dataclass
class Slot:
    valid: bool = False
    closing: bool = False
    locked: bool = False
    length: int = 0
    policy: int = 0
    gen: int = 0
    words: list = field(default_factory=lambda: [0] * KEY_SLOT_WORDS)
    flips: list = field(default_factory=lambda: [0] * KEY_SLOT_WORDS)

    def key(self):
        raw = b"".join(w.to_bytes(8, "little") for w in self.words)
        return raw[:self.length]


@dataclass
class User:
    """An engine's job that holds a slot: from its accepted key request to its end."""
    slot: int
    queue: int
    released: bool = False     # past its release point: a zeroization waits for it
    killed: bool = False       # a zeroization ended it before its release point


@dataclass
class Operation:
    """One load, zeroization or lock, from the load port or the CSR path."""
    op: int
    slot: int
    key: bytes = b""
    length: int = 0
    policy: int = 0
    from_csr: bool = False
    reason: int = KEY_REF_NONE
    done: bool = False
    killed: tuple = ()         # engines whose jobs it ended with ST_KEY_ZEROIZED


class KeyStoreModel:
    """Key slots of one configuration and the engines that use them.

    cfg: hce_queue_model.HceConfig (num_keys, num_queues, num_cores). Methods follow the
    events of doc/keys.rst. `events` collects the RAS error words of key reads; `ram_reads`
    counts key RAM words read by fetches (a refused fetch reads none).
    """

    def __init__(self, cfg):
        self.cfg = cfg
        self.num_keys = cfg.num_keys
        self.reset()

    # ---- reset -------------------------------------------------------------------------------
    def reset(self):
        """Reset of the engine domain (or both): every slot empty, unlocked, count 0, the RAM
        zero-filled, no user, no operation, the CSR staging registers zero."""
        self.slots = [Slot() for _ in range(self.num_keys)]
        self.users = {}
        self.pending = None
        self.events = []
        self.ram_reads = 0
        self.csr_reset()

    def engine_reset(self):
        """Reset of the engine domain alone: every slot empty as after reset(), and an
        operation in flight ends with its one done report, refused with KEY_REF_RESET (on the
        CSR path KEY_STATUS shows it); the CSR staging registers, in the bus domain, keep their
        values. Returns that operation, or None."""
        opn = self.pending
        kept = (self.staging, self.staging_len, self.staging_policy, self.csr_status,
                self.csr_key_off)
        self.reset()
        (self.staging, self.staging_len, self.staging_policy, self.csr_status,
         self.csr_key_off) = kept
        if opn is not None:
            opn.reason = KEY_REF_RESET
            opn.done = False
            if opn.from_csr:
                self._csr_result(opn)
        return opn

    def bus_reset(self):
        """Reset of the bus domain alone: every slot is zeroized as by a load-port ZEROIZE
        (each count advances by one) and its lock cleared; jobs in flight are aborted by the
        reset and the CSR staging registers are cleared."""
        for engine in list(self.users):
            self.abort(engine)
        self.pending = None
        for index, slot in enumerate(self.slots):
            self._clear(index)
            slot.locked = False
            slot.closing = False
        self.csr_reset()

    # ---- operations --------------------------------------------------------------------------
    def operate(self, op, slot, key=b"", policy=0, length=None, from_csr=False,
                csr_key_off=False):
        """Start one operation. Returns the Operation: refused (reason), done at once, or
        pending while users of the slot drain (then `done` turns True at the last end). The
        intake serves one operation at a time: while one is pending, a load-port transfer is
        not taken (key_ready_o is low; None is returned) and a CSR command is refused with
        KEY_REF_BUSY."""
        key = bytes(key)
        length = len(key) if length is None else length
        queue_mask = ((1 << self.cfg.num_queues) - 1) << 24
        stored = policy & POLICY_STORED_MASK & ~(0xFF << 24 & ~queue_mask)
        opn = Operation(op, slot, key, length, stored, from_csr)
        if self.pending is not None:
            if not from_csr:
                return None
            opn.reason = KEY_REF_BUSY
            return opn
        if slot >= self.num_keys:
            opn.reason = KEY_REF_SLOT
        elif from_csr and csr_key_off and op != KEY_OP_ZEROIZE:
            opn.reason = KEY_REF_CSR_OFF
        elif op in (KEY_OP_LOAD, KEY_OP_LOAD_LOCK) and length > KEY_MAX_BYTES:
            opn.reason = KEY_REF_LENGTH
        elif self.slots[slot].locked and (op in (KEY_OP_LOAD, KEY_OP_LOAD_LOCK) or
                                          (op == KEY_OP_ZEROIZE and from_csr)):
            opn.reason = KEY_REF_LOCKED
        if opn.reason != KEY_REF_NONE:
            return opn
        if op == KEY_OP_LOCK:
            self.slots[slot].locked = True
            opn.done = True
            return opn
        # LOAD, LOAD_LOCK and ZEROIZE close the slot and end the users before their release.
        self.slots[slot].closing = True
        killed = []
        for engine, user in self.users.items():
            if user.slot == slot and not user.released and not user.killed:
                user.killed = True
                killed.append(engine)
        opn.killed = tuple(killed)
        self.pending = opn
        self._try_finish()
        return opn

    def load(self, slot, key, policy, lock=False, **kw):
        return self.operate(KEY_OP_LOAD_LOCK if lock else KEY_OP_LOAD, slot, key, policy, **kw)

    def zeroize(self, slot, **kw):
        return self.operate(KEY_OP_ZEROIZE, slot, **kw)

    def lock(self, slot, **kw):
        return self.operate(KEY_OP_LOCK, slot, **kw)

    def _clear(self, index):
        slot = self.slots[index]
        slot.valid = False
        slot.length = 0
        slot.policy = 0
        slot.words = [0] * KEY_SLOT_WORDS
        slot.flips = [0] * KEY_SLOT_WORDS
        slot.gen = (slot.gen + 1) % (1 << KEY_GEN_W)

    def _try_finish(self):
        opn = self.pending
        if opn is None or any(u.slot == opn.slot for u in self.users.values()):
            return
        slot = self.slots[opn.slot]
        self._clear(opn.slot)
        if opn.op in (KEY_OP_LOAD, KEY_OP_LOAD_LOCK):
            raw = opn.key[:opn.length].ljust(KEY_SLOT_WORDS * 8, b"\0")
            slot.words = [int.from_bytes(raw[8 * i:8 * i + 8], "little")
                          for i in range(KEY_SLOT_WORDS)]
            slot.length = opn.length
            slot.policy = opn.policy
            slot.valid = True
            slot.locked = slot.locked or opn.op == KEY_OP_LOAD_LOCK
        slot.closing = False
        opn.done = True
        self.pending = None
        if opn.from_csr:
            self.csr_status["done"], self.csr_status["busy"] = 1, 0

    # ---- key use -----------------------------------------------------------------------------
    def request(self, engine, slot, mode, queue, kind=KEY_USE_FETCH, gen=None):
        """A key request of an engine's job. Returns (status, key bytes). On ST_OK the engine
        is a user of the slot until end() or abort(). A HOLD carries the session's load
        count: another count is ST_KEY_CHANGED."""
        assert engine not in self.users, "one key user per engine at a time"
        s = self.slots[slot]
        if not s.valid or s.closing:
            return ST_KEY_EMPTY, b""
        if kind == KEY_USE_HOLD:
            if gen != s.gen:
                return ST_KEY_CHANGED, b""
        elif not (s.policy >> mode) & 1 or not (s.policy >> (24 + queue)) & 1:
            return ST_KEY_POLICY, b""
        if kind == KEY_USE_FETCH:
            words = (s.length + 7) // 8
            self.ram_reads += words
            status = ST_OK
            for w in range(words):
                flips = s.flips[w]
                if flips:
                    cls = RAS_CLASS_CORR if flips == 1 else RAS_CLASS_UNCORR
                    self.events.append(ras_word(cls, slot * KEY_SLOT_WORDS + w, queue))
                    if flips > 1:
                        status = ST_ECC_KEY
            if status != ST_OK:
                return status, b""
        self.users[engine] = User(slot, queue)
        return ST_OK, (s.key() if kind == KEY_USE_FETCH else b"")

    def release(self, engine):
        """The job's release point: the squeeze unit offers its first output beat. From here a
        zeroization no longer ends it; it waits for the job's end."""
        user = self.users.get(engine)
        if user is not None and not user.killed:
            user.released = True

    def end(self, engine, status=ST_OK):
        """The job's status leaves the engine. Returns its final status: ST_KEY_ZEROIZED if a
        zeroization ended it before its release point, else `status`."""
        user = self.users.pop(engine, None)
        if user is not None and user.killed:
            status = ST_KEY_ZEROIZED
        self._try_finish()
        return status

    def abort(self, engine):
        """Abort of the engine's job: it ends with ST_ABORTED and lets go of the slot (a
        request still outstanding is answered and its response discarded)."""
        self.users.pop(engine, None)
        self._try_finish()
        return ST_ABORTED

    def gen(self, slot):
        return self.slots[slot].gen

    # ---- errors ------------------------------------------------------------------------------
    def inject(self, slot, word, bits=2):
        """Flip `bits` codeword bits of one stored word (until the slot is written again)."""
        self.slots[slot].flips[word] += bits

    # ---- secrets -----------------------------------------------------------------------------
    def key_copies(self, key):
        """Places in the model's state that hold the key bytes `key` (slot words, staging)."""
        key = bytes(key)
        found = []
        if not key:
            return found
        for index, slot in enumerate(self.slots):
            if key in b"".join(w.to_bytes(8, "little") for w in slot.words):
                found.append(f"slot {index}")
        if key in self.staging_bytes():
            found.append("csr staging")
        return found

    # ---- CSR path ----------------------------------------------------------------------------
    def csr_reset(self):
        self.staging = [0] * KEY_CSR_WORDS
        self.staging_len = 0
        self.staging_policy = 0
        self.csr_status = {"busy": 0, "done": 0, "refused": 0, "reason": 0, "slot": 0}
        self.csr_key_off = False

    def staging_bytes(self):
        return b"".join(w.to_bytes(4, "little") for w in self.staging)

    def csr_write(self, offset, value, prot=AXPROT_PRIV):
        """One AXI4-Lite write into the key range. Returns the response (OKAY or SLVERR)."""
        privileged_secure = (prot & AXPROT_PRIV) and not (prot & AXPROT_NONSEC)
        if offset not in KEY_WRITE_ONLY and offset != KEY_STATUS:
            return RESP_SLVERR                       # unmapped, or a read-only bit map
        if not privileged_secure:
            return RESP_SLVERR
        if self.csr_key_off and offset in (KEY_LEN, KEY_POLICY) + KEY_WRITE_ONLY[:KEY_CSR_WORDS]:
            return RESP_SLVERR                       # CFG_LOCK.KEY_CSR
        if offset == KEY_STATUS:                     # DONE and REFUSED are write-1-to-clear
            if value & 2:
                self.csr_status["done"] = 0
            if value & 4:
                self.csr_status["refused"] = 0
            return RESP_OKAY
        if KEY_DATA0 <= offset < KEY_DATA0 + 4 * KEY_CSR_WORDS:
            self.staging[(offset - KEY_DATA0) // 4] = value & 0xFFFFFFFF
        elif offset == KEY_LEN:
            self.staging_len = value & 0x7F
        elif offset == KEY_POLICY:
            self.staging_policy = value & 0xFFFFFFFF
        elif offset == KEY_CMD:
            return self._csr_cmd(value)
        return RESP_OKAY

    def _csr_cmd(self, value):
        slot, op = value & 0xF, (value >> 8) & 0x3
        opn = self.operate(op, slot, self.staging_bytes(), self.staging_policy,
                           length=self.staging_len, from_csr=True,
                           csr_key_off=self.csr_key_off)
        if opn.reason == KEY_REF_BUSY:
            self._csr_result(opn)
            return RESP_SLVERR                       # and the staging registers are kept
        self.staging = [0] * KEY_CSR_WORDS           # cleared once the command is taken
        self.staging_len = 0
        self.staging_policy = 0
        self._csr_result(opn)
        return RESP_OKAY

    def _csr_result(self, opn):
        st = self.csr_status
        st["slot"] = opn.slot & 0xF
        if opn.reason != KEY_REF_NONE:
            st["refused"], st["reason"] = 1, opn.reason
        else:
            st["reason"] = 0
            st["done"] = int(opn.done)
        st["busy"] = int(self.pending is not None)

    def csr_read(self, offset, prot=AXPROT_PRIV):
        """One AXI4-Lite read into the key range: (data, response). Every write-only key
        register reads 0; KEY_STATUS and the slot bit maps read their state."""
        privileged_secure = (prot & AXPROT_PRIV) and not (prot & AXPROT_NONSEC)
        if offset not in KEY_WRITE_ONLY + KEY_READ_ONLY:
            return 0, RESP_SLVERR
        if not privileged_secure:
            return 0, RESP_SLVERR
        if offset == KEY_STATUS:
            st = self.csr_status
            st["busy"] = int(self.pending is not None)
            return (st["busy"] | st["done"] << 1 | st["refused"] << 2 | st["reason"] << 4 |
                    st["slot"] << 8), RESP_OKAY
        if offset == KEY_SLOT_VALID:
            return sum(int(s.valid) << i for i, s in enumerate(self.slots)), RESP_OKAY
        if offset == KEY_SLOT_LOCKED:
            return sum(int(s.locked) << i for i, s in enumerate(self.slots)), RESP_OKAY
        return 0, RESP_OKAY


def ras_word(cls, addr, queue, job_valid=True):
    """Error word (ras_err_word_t) of a key store read: source KEY, {slot, word} address."""
    return (RAS_SRC_KEY << 27) | (cls << 24) | ((queue & 7) << 19) | (int(job_valid) << 18) | \
        (addr & 0xFFFF)


# ------------------------------------------------------------------------------------------
# One OP_MAC job through the key store
# ------------------------------------------------------------------------------------------
ZEROIZE_POINTS = ("none", "queued", "before_request", "key_request", "inner_pass",
                  "last_key_block", "output_before_release", "after_release")


def mac_job(store, engine, slot, mode, queue, msg, out_len=0, custom=b"", n_len=0,
            zeroize_at="none", from_csr=False):
    """Expected (JobResult, zeroize Operation or None) of one OP_MAC job on `engine` with the
    zeroization of its slot (if any) at one of ZEROIZE_POINTS:

    queued, before_request: the slot is zeroized before the job's key request (the job waits
    in the queue or in the engine); key_request to output_before_release: between the accepted
    key request and the release point (the inner pass, the last key-dependent block, the
    output held in the squeeze unit); after_release: after the first output beat is offered.
    """
    if slot >= store.num_keys or n_len:
        return hm.JobResult(b"", ST_BAD_FIELD), None       # dispatcher checks 6 and 7
    if mode in hm.SHA2_MODES and out_len > hm.digest_bytes(mode):
        return hm.JobResult(b"", hm.ST_BAD_LENGTH), None   # dispatcher check 8
    opn = None
    if zeroize_at in ("queued", "before_request"):
        opn = store.zeroize(slot, from_csr=from_csr)
    status, key = store.request(engine, slot, mode, queue)
    if status != ST_OK:
        return hm.JobResult(b"", status), opn
    name = b"KMAC" if mode in hm.KMAC_MODES else b""
    res = hm.engine_job(hm.OP_MAC, mode, msg, out_len, key=key, name=name, custom=custom)
    if zeroize_at in ("key_request", "inner_pass", "last_key_block", "output_before_release"):
        opn = store.zeroize(slot, from_csr=from_csr)
    store.release(engine)
    if zeroize_at == "after_release":
        opn = store.zeroize(slot, from_csr=from_csr)
    final = store.end(engine, res.status)
    if final != res.status:
        return hm.JobResult(b"", final), opn
    return res, opn
