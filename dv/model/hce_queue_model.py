"""Transaction-level reference model of the Abacus-HCE queues, descriptors and completions.

The model follows the programming model of the architecture specification: the descriptor and
completion record layouts of the shared package (desc_t, desc_cust_t, cpl_t, little-endian in
memory), the submission and completion rings of the register map (entry i of a submission ring
at SQ_BASE + 64 * i, of a completion ring at CQ_BASE + 16 * i, the phase bit 1 on the first pass
and flipped at each wrap), the descriptor checks with their status codes, and the job rules of
the engine (output length 0 = the mode's digest size, fixed-output modes truncate to 1..digest
bytes, XOF modes produce exactly out_len bytes).

Given a descriptor, the memory it reads and the bus faults that the memory model will inject, the
model predicts the completion record (status, out_bytes, tag, opcode, sq_index, queue, phase) and
the memory writes the job must make. Completions of one queue may arrive in any order (jobs run
on different cores), so a record is matched by its submission ring index, while its phase is
predicted from the completion slot it occupies.

Digests come from the project's engine job model (hce_hash_model: hash_bytes, hmac_bytes,
kmac_bytes), which also holds the one copy of the package's opcode and mode encodings and mode
tables that this model uses; see ref_digest() and ref_mac().
"""

from dataclasses import dataclass, field
import struct

try:  # imported as part of the dv.model package or with dv/model on the path
    from . import hce_hash_model as hm
except ImportError:  # pragma: no cover
    import hce_hash_model as hm

# -------------------------------------------------------------------------------------------------
# Encodings of the shared package
# -------------------------------------------------------------------------------------------------
OP_NOP = hm.OP_NOP
OP_HASH = hm.OP_HASH
OP_MAC = hm.OP_MAC
OP_CHAIN = hm.OP_CHAIN
OP_TREE = hm.OP_TREE
OP_INIT = hm.OP_INIT
OP_UPDATE = hm.OP_UPDATE
OP_FINAL = hm.OP_FINAL
OP_SQUEEZE = hm.OP_SQUEEZE
OP_CLEAR = 0x09
OPCODES_DEFINED = {OP_NOP, OP_HASH, OP_MAC, OP_CHAIN, OP_TREE, OP_INIT, OP_UPDATE, OP_FINAL,
                   OP_SQUEEZE, OP_CLEAR}

MODE_SHA224 = hm.MODE_SHA224
MODE_SHA256 = hm.MODE_SHA256
MODE_SHA384 = hm.MODE_SHA384
MODE_SHA512 = hm.MODE_SHA512
MODE_SHA512_224 = hm.MODE_SHA512_224
MODE_SHA512_256 = hm.MODE_SHA512_256
MODE_SHA3_224 = hm.MODE_SHA3_224
MODE_SHA3_256 = hm.MODE_SHA3_256
MODE_SHA3_384 = hm.MODE_SHA3_384
MODE_SHA3_512 = hm.MODE_SHA3_512
MODE_SHAKE128 = hm.MODE_SHAKE128
MODE_SHAKE256 = hm.MODE_SHAKE256
MODE_CSHAKE128 = hm.MODE_CSHAKE128
MODE_CSHAKE256 = hm.MODE_CSHAKE256
MODE_KMAC128 = hm.MODE_KMAC128
MODE_KMAC256 = hm.MODE_KMAC256
MODE_KMACXOF128 = hm.MODE_KMACXOF128
MODE_KMACXOF256 = hm.MODE_KMACXOF256

FLAG_IRQ = 0
FLAG_FENCE = 1
FLAG_KEEP_CTX = 2
FLAG_NO_PAIR = 3
FLAGS_RESERVED = 0xF0     # flags bits 7:4, zero

ST_OK = 0x00
ST_DESC_SLVERR = 0x01
ST_DESC_DECERR = 0x02
ST_RD_SLVERR = 0x03
ST_RD_DECERR = 0x04
ST_WR_SLVERR = 0x05
ST_WR_DECERR = 0x06
ST_RD_TIMEOUT = 0x07
ST_WR_TIMEOUT = 0x08
ST_DESC_TIMEOUT = 0x09
ST_CPL_SLVERR = 0x0A
ST_CPL_DECERR = 0x0B
ST_CPL_TIMEOUT = 0x0C
ST_ECC_DESC = 0x10
ST_ECC_RDBUF = 0x11
ST_ECC_CTX = 0x12
ST_ECC_KEY = 0x13
ST_ECC_STACK = 0x14
ST_ECC_WRBUF = 0x15
ST_STATE_PARITY = 0x18
ST_KEY_POLICY = 0x20
ST_KEY_ZEROIZED = 0x21
ST_KEY_EMPTY = 0x22
ST_KEY_CHANGED = 0x23
ST_BAD_OPCODE = 0x30
ST_BAD_MODE = 0x31
ST_BAD_LENGTH = 0x32
ST_BAD_FIELD = 0x33
ST_BAD_SPILL = 0x34
ST_CTX_INVALID = 0x38
ST_CTX_BUSY = 0x39
ST_ABORTED = 0x3F

# Every status code above by value, for messages; the one list of the models.
STATUS_NAMES = {value: name for name, value in globals().items()
                if name.startswith("ST_") and isinstance(value, int)}

SHA2_MODES = hm.SHA2_MODES
SHA3_MODES = hm.SHA3_MODES
SHAKE_MODES = hm.SHAKE_MODES
CSHAKE_MODES = hm.CSHAKE_MODES
KMAC_MODES = hm.KMAC_MODES
XOF_MODES = hm.XOF_MODES
CUST_MODES = hm.CUST_MODES
VALID_MODES = hm.VALID_MODES
# Modes that OP_HASH runs: every unkeyed mode (KMAC needs a key and so OP_MAC).
HASH_MODES = SHA2_MODES + SHA3_MODES + SHAKE_MODES + CSHAKE_MODES
# Modes that OP_MAC runs: HMAC with a SHA-2 mode, KMAC and KMACXOF.
MAC_MODES = SHA2_MODES + KMAC_MODES
MODE_NAMES = hm.MODE_NAMES

# Block size (SHA-2) or rate (Keccak) in bytes, as hce_pkg::mode_block_bytes.
BLOCK_BYTES = {mode: hm.block_bytes(mode) for mode in VALID_MODES}
# Digest bytes of a fixed-output mode, default output of an XOF, as hce_pkg::mode_digest_bytes.
DIGEST_BYTES = {mode: hm.digest_bytes(mode) for mode in VALID_MODES}
HASHLIB_NAMES = hm.HASHLIB_NAMES

DESC_BYTES = 64
CPL_BYTES = 16
AXI_OKAY = 0
AXI_SLVERR = 2
AXI_DECERR = 3


# -------------------------------------------------------------------------------------------------
# Configurations (hce_pkg::CFG_DATACENTER_ROT, hce_pkg::CFG_SECURE_BOOT)
# -------------------------------------------------------------------------------------------------
@dataclass(frozen=True)
class HceConfig:
    name: str
    sel: int              # hce_pkg::config_e value, the hce_top Config parameter
    num_cores: int
    num_queues: int
    num_ctx: int
    num_keys: int
    axi_data_w: int
    rd_outstanding: int
    rd_buf_bytes: int
    wr_outstanding: int
    tree_stack_depth: int

    @property
    def axi_bytes(self):
        return self.axi_data_w // 8


CFG_DATACENTER_ROT = HceConfig("datacenter_rot", 0, 4, 8, 64, 16, 128, 16, 4096, 8, 256)
CFG_SECURE_BOOT = HceConfig("secure_boot", 1, 1, 2, 4, 2, 64, 2, 512, 2, 64)
CONFIGS = {0: CFG_DATACENTER_ROT, 1: CFG_SECURE_BOOT}


# -------------------------------------------------------------------------------------------------
# Reference digests
# -------------------------------------------------------------------------------------------------
def ref_digest(mode, msg, out_len, n_str=b"", s_str=b""):
    """Expected output bytes of OP_HASH, from the engine job model."""
    return bytes(hm.hash_bytes(mode, bytes(msg), out_len, bytes(n_str), bytes(s_str)))


# -------------------------------------------------------------------------------------------------
# Descriptor and completion record
# -------------------------------------------------------------------------------------------------
@dataclass
class HceDescriptor:
    """desc_t (with the desc_cust_t view of bytes 32..63), 64 bytes little-endian."""
    opcode: int = OP_HASH
    mode: int = MODE_SHA256
    flags: int = 0
    key_slot: int = 0
    rsvd4: int = 0
    ctx_slot: int = 0
    tag: int = 0
    src_addr: int = 0
    src_len: int = 0
    out_len: int = 0
    dst_addr: int = 0
    cust_addr: int = 0
    n_len: int = 0
    s_len: int = 0
    spec_tail: bytes = bytes(20)  # bytes 44..63

    def pack(self):
        head = struct.pack("<BBBBBBHQIIQQHH", self.opcode & 0xFF, self.mode & 0xFF,
                           self.flags & 0xFF, self.key_slot & 0xFF, self.rsvd4 & 0xFF,
                           self.ctx_slot & 0xFF, self.tag & 0xFFFF, self.src_addr,
                           self.src_len & 0xFFFFFFFF, self.out_len & 0xFFFFFFFF, self.dst_addr,
                           self.cust_addr, self.n_len & 0xFFFF, self.s_len & 0xFFFF)
        data = head + bytes(self.spec_tail)
        assert len(data) == DESC_BYTES
        return data

    @classmethod
    def unpack(cls, data):
        f = struct.unpack("<BBBBBBHQIIQQHH", bytes(data[:44]))
        return cls(*f, spec_tail=bytes(data[44:64]))

    def describe(self):
        return (f"op=0x{self.opcode:02x} mode={MODE_NAMES.get(self.mode, hex(self.mode))} "
                f"flags=0x{self.flags:02x} tag=0x{self.tag:04x} src=0x{self.src_addr:x}+"
                f"{self.src_len} dst=0x{self.dst_addr:x} out_len={self.out_len}"
                + (f" cust=0x{self.cust_addr:x} n={self.n_len} s={self.s_len}"
                   if self.mode in CUST_MODES else ""))


@dataclass
class HceCompletion:
    """cpl_t, 16 bytes little-endian."""
    tag: int = 0
    opcode: int = 0
    status: int = 0
    phase: int = 0
    queue: int = 0
    sq_index: int = 0
    out_bytes: int = 0
    detail: int = 0

    def pack(self):
        return struct.pack("<HBBBBHII", self.tag, self.opcode, self.status, self.phase,
                           self.queue, self.sq_index, self.out_bytes, self.detail)

    @classmethod
    def unpack(cls, data):
        return cls(*struct.unpack("<HBBBBHII", bytes(data[:CPL_BYTES])))

    def describe(self):
        return (f"q={self.queue} sq_index={self.sq_index} tag=0x{self.tag:04x} "
                f"op=0x{self.opcode:02x} status={STATUS_NAMES.get(self.status, hex(self.status))}"
                f" phase={self.phase} out_bytes={self.out_bytes} detail=0x{self.detail:08x}")


@dataclass(slots=True)
class HceExpected:
    """What one descriptor must produce. Slotted: a test that sets a field the class does not
    have fails at once instead of having no effect."""
    queue: int
    sq_index: int
    desc: HceDescriptor
    status: int
    tag: int | None            # None: not checked (descriptor bytes lost to a read error)
    opcode: int | None
    out_bytes: int | None      # None: not checked (write error: partial writes possible)
    output: bytes              # bytes expected at dst_addr (empty unless status == ST_OK)
    write_range: tuple | None  # (addr, length) the job may write, None if it may write nothing
    irq: bool                  # the record sets the queue's IRQ_STATUS bit
    may_abort: bool = False    # a CTRL.ABORT may have found the job in an engine
    # Statuses the specification allows in place of `status` for a job that an event (a
    # reset of one domain, a zeroize, an injected error) may or may not have hit; the test
    # names them from the event it caused. With one of them the job writes nothing: out_bytes
    # 0 and the record sets IRQ_STATUS.
    alt_status: tuple = ()

    def describe(self):
        return (f"q={self.queue} sq_index={self.sq_index} {self.desc.describe()} -> "
                f"{STATUS_NAMES.get(self.status, hex(self.status))} out_bytes={self.out_bytes}")


# -------------------------------------------------------------------------------------------------
# The model
# -------------------------------------------------------------------------------------------------
@dataclass
class _QueueState:
    sq_base: int = 0
    sq_log2: int = 1
    cq_base: int = 0
    cq_log2: int = 1
    halt_on_err: bool = False
    sq_tail: int = 0          # software's tail (doorbell value)
    cq_written: int = 0       # records written since the ring was set up (slot and phase)
    halted: bool = False
    last_err_status: int = 0
    outstanding: dict = field(default_factory=dict)   # sq_index -> HceExpected
    # Descriptors written again at a ring position whose earlier descriptor has no record yet
    # (the ring position is free once the engine has handed the earlier one on): sq_index ->
    # [HceExpected] in submission order, behind outstanding[sq_index].
    reused: dict = field(default_factory=dict)
    irq_pending: bool = False

    @property
    def sq_size(self):
        return 1 << self.sq_log2

    @property
    def cq_size(self):
        return 1 << self.cq_log2


class HceQueueModel:
    """Queue, descriptor and completion model of one hce_top instance.

    mem:   object with read(addr, length) -> bytes (the source buffers, as software wrote them).
    fault: callable (addr, length, is_write) -> AXI response (AXI_OKAY, AXI_SLVERR, AXI_DECERR)
           that the memory model returns for any beat touching that range; the worst response
           over the range counts (DECERR over SLVERR).
    supported_opcodes: opcodes the built engine runs; every other defined opcode ends with
           ST_BAD_OPCODE (the engine rule for units not built yet).
    keys: slot -> (key bytes, policy) loaded into the key store; None when there is no key store.
    """

    def __init__(self, cfg, mem, fault=None, supported_opcodes=(OP_NOP, OP_HASH), keys=None):
        self.cfg = cfg
        self.mem = mem
        self.fault = fault or (lambda addr, length, is_write: AXI_OKAY)
        self.supported_opcodes = set(supported_opcodes)
        self.keys = keys
        self.queues = [_QueueState() for _ in range(cfg.num_queues)]

    # ---- ring set-up and doorbells ----------------------------------------------------------
    def configure_queue(self, q, sq_base, sq_log2, cq_base, cq_log2, halt_on_err=False):
        assert sq_base % 64 == 0, "submission ring base must be 64-byte aligned"
        assert cq_base % 16 == 0, "completion ring base must be 16-byte aligned"
        assert 1 <= sq_log2 <= 15 and 1 <= cq_log2 <= 15
        self.queues[q] = _QueueState(sq_base, sq_log2, cq_base, cq_log2, halt_on_err)

    def sq_slot_addr(self, q, index):
        st = self.queues[q]
        return st.sq_base + DESC_BYTES * (index % st.sq_size)

    def cq_slot_addr(self, q, index):
        st = self.queues[q]
        return st.cq_base + CPL_BYTES * (index % st.cq_size)

    def submit(self, q, desc, reuse=False):
        """Software wrote desc at the queue's tail slot; returns the expectation for it.

        reuse: software found the slot free by SQ_HEAD (the engine has handed its earlier
        descriptor on), which may still have no record: the two share the job identity
        (queue, sq_index), and their records are told apart by tag (programming model,
        "Rings and doorbells"). Without it the slot must have no descriptor in flight."""
        st = self.queues[q]
        index = st.sq_tail
        if not reuse and len(st.outstanding) >= st.sq_size - 1:
            raise RuntimeError(f"queue {q}: submission ring full")
        if index in st.outstanding and not reuse:
            raise RuntimeError(f"queue {q}: slot {index} still holds a descriptor without a "
                               f"completion record")
        exp = self.predict(q, index, desc)
        if index in st.outstanding:
            st.reused.setdefault(index, []).append(exp)
        else:
            st.outstanding[index] = exp
        st.sq_tail = (index + 1) % st.sq_size
        return exp

    # ---- descriptor decode and checks --------------------------------------------------------
    def _worst_fault(self, addr, length, is_write):
        if length == 0:
            return AXI_OKAY
        return self.fault(addr, length, is_write)

    def check_fields(self, desc):
        """Status of the descriptor field checks (ST_OK when the job may run), in the order of
        the programming model's "Descriptor checks": the first failing check is the status."""
        if desc.opcode == OP_NOP:
            return ST_OK
        if desc.opcode not in OPCODES_DEFINED or desc.opcode not in self.supported_opcodes:
            return ST_BAD_OPCODE
        if desc.opcode == OP_HASH and desc.mode not in HASH_MODES:
            return ST_BAD_MODE
        if desc.opcode == OP_MAC and desc.mode not in MAC_MODES:
            return ST_BAD_MODE
        if desc.rsvd4 != 0 or desc.flags & FLAGS_RESERVED:
            return ST_BAD_FIELD
        if desc.opcode == OP_MAC and desc.key_slot >= self.cfg.num_keys:
            return ST_BAD_FIELD
        if desc.mode in CUST_MODES and any(desc.spec_tail):
            return ST_BAD_FIELD
        if desc.mode in KMAC_MODES and desc.n_len != 0:
            return ST_BAD_FIELD
        # SHA-2 (HMAC included) and SHA-3 truncate to 1..digest bytes; the XOFs and KMAC take
        # any length (NIST SP 800-185 section 4.3: KMAC's output length L is a parameter).
        if desc.mode in SHA2_MODES + SHA3_MODES and desc.out_len > DIGEST_BYTES[desc.mode]:
            return ST_BAD_LENGTH
        return ST_OK

    def out_len_of(self, desc):
        """Bytes the job writes at dst_addr when it succeeds."""
        if desc.opcode == OP_NOP:
            return 0
        return desc.out_len if desc.out_len != 0 else DIGEST_BYTES[desc.mode]

    def predict(self, q, index, desc):
        """Expected completion of desc at submission index `index` of queue q."""
        st = self.queues[q]
        irq_flag = bool(desc.flags & (1 << FLAG_IRQ))

        def result(status, out_bytes=0, output=b"", write_range=None, tag_known=True):
            return HceExpected(q, index, desc, status,
                               desc.tag if tag_known else None,
                               desc.opcode if tag_known else None,
                               out_bytes, output, write_range, irq_flag or status != ST_OK)

        # The descriptor read itself.
        resp = self._worst_fault(self.sq_slot_addr(q, index), DESC_BYTES, False)
        if resp != AXI_OKAY:
            return result(ST_DESC_DECERR if resp == AXI_DECERR else ST_DESC_SLVERR,
                          tag_known=False)
        status = self.check_fields(desc)
        if status != ST_OK:
            return result(status)
        if desc.opcode == OP_NOP:
            return result(ST_OK)
        # Source reads: N and S from cust_addr (modes with customization strings), then the
        # message from src_addr.
        reads = []
        if desc.mode in CUST_MODES:
            reads.append((desc.cust_addr, desc.n_len + desc.s_len))
        reads.append((desc.src_addr, desc.src_len))
        worst = AXI_OKAY
        for addr, length in reads:
            worst = max(worst, self._worst_fault(addr, length, False))
        if worst != AXI_OKAY:
            return result(ST_RD_DECERR if worst == AXI_DECERR else ST_RD_SLVERR)
        if desc.opcode == OP_MAC:
            return self._predict_mac(desc, result)
        out_len = self.out_len_of(desc)
        msg = self.mem.read(desc.src_addr, desc.src_len) if desc.src_len else b""
        n_str = s_str = b""
        if desc.mode in CUST_MODES:
            cust = self.mem.read(desc.cust_addr, desc.n_len + desc.s_len)
            n_str, s_str = cust[:desc.n_len], cust[desc.n_len:]
        output = ref_digest(desc.mode, msg, out_len, n_str, s_str)
        wresp = self._worst_fault(desc.dst_addr, out_len, True)
        if wresp != AXI_OKAY:
            return result(ST_WR_DECERR if wresp == AXI_DECERR else ST_WR_SLVERR,
                          out_bytes=None, write_range=(desc.dst_addr, out_len))
        return result(ST_OK, out_len, output, (desc.dst_addr, out_len))

    def _predict_mac(self, desc, result):
        if self.keys is None or desc.key_slot not in self.keys:
            return result(ST_KEY_EMPTY)
        key, policy = self.keys[desc.key_slot]
        if not policy & (1 << desc.mode):
            return result(ST_KEY_POLICY)
        out_len = self.out_len_of(desc)
        msg = self.mem.read(desc.src_addr, desc.src_len) if desc.src_len else b""
        n_str = b"KMAC"
        s_str = b""
        if desc.mode in KMAC_MODES and desc.s_len:
            # KMAC's function name N is "KMAC" (n_len is 0); S is read from cust_addr.
            s_str = self.mem.read(desc.cust_addr, desc.s_len)
        output = ref_mac(desc.mode, key, msg, out_len, s_str, n_str)
        wresp = self._worst_fault(desc.dst_addr, out_len, True)
        if wresp != AXI_OKAY:
            return result(ST_WR_DECERR if wresp == AXI_DECERR else ST_WR_SLVERR,
                          out_bytes=None, write_range=(desc.dst_addr, out_len))
        return result(ST_OK, out_len, output, (desc.dst_addr, out_len))

    # ---- completions ------------------------------------------------------------------------
    def expected_phase(self, q, cq_count):
        """Phase of the record written as the cq_count-th (from 0) since the ring was set up."""
        st = self.queues[q]
        return 1 - ((cq_count >> st.cq_log2) & 1)

    def observe(self, q, rec):
        """Check one completion record read from queue q's ring at its next slot.

        Returns (expectation or None, list of mismatch strings).
        """
        st = self.queues[q]
        errors = []
        slot = st.cq_written % st.cq_size
        phase = self.expected_phase(q, st.cq_written)
        st.cq_written += 1
        if rec.phase & 1 != phase:
            errors.append(f"phase bit {rec.phase & 1}, expected {phase} (completion slot "
                          f"{slot})")
        if rec.queue != q:
            errors.append(f"queue field {rec.queue}, expected {q}")
        exp = st.outstanding.pop(rec.sq_index, None)
        later = st.reused.pop(rec.sq_index, [])
        if later:
            # Several descriptors in flight with this identity: the record's tag names it.
            waiting = [exp] + later
            exp = next((e for e in waiting if e.tag == rec.tag), waiting[0])
            waiting.remove(exp)
            st.outstanding[rec.sq_index] = waiting[0]
            if waiting[1:]:
                st.reused[rec.sq_index] = waiting[1:]
        if exp is None:
            errors.append(f"sq_index {rec.sq_index} has no outstanding descriptor (duplicate "
                          f"or spurious completion)")
            return None, errors
        if exp.may_abort and rec.status == ST_ABORTED:
            # An aborted job ends with ST_ABORTED and 0 output bytes (programming model,
            # "Abort" and "Completion record"); its record always sets IRQ_STATUS. `output`
            # keeps the bytes the job would have written, for the zero-fill check.
            if rec.out_bytes != 0:
                errors.append(f"out_bytes {rec.out_bytes} on an aborted job, expected 0")
            exp.status = ST_ABORTED
            exp.out_bytes = 0
            exp.irq = True
        if rec.status in exp.alt_status and rec.status != exp.status:
            if rec.out_bytes != 0:
                errors.append(f"out_bytes {rec.out_bytes} with "
                              f"{STATUS_NAMES.get(rec.status, hex(rec.status))}, expected 0")
            # The expectation becomes that one of the test's named statuses.
            exp.status = exp.alt_status[exp.alt_status.index(rec.status)]
            exp.out_bytes = 0
            exp.irq = True
        if rec.status != exp.status:
            errors.append(f"status {STATUS_NAMES.get(rec.status, hex(rec.status))}, expected "
                          f"{STATUS_NAMES.get(exp.status, hex(exp.status))}")
        if exp.tag is not None and rec.tag != exp.tag:
            errors.append(f"tag 0x{rec.tag:04x}, expected 0x{exp.tag:04x}")
        if exp.opcode is not None and rec.opcode != exp.opcode:
            errors.append(f"opcode 0x{rec.opcode:02x}, expected 0x{exp.opcode:02x}")
        if exp.out_bytes is not None and rec.out_bytes != exp.out_bytes:
            errors.append(f"out_bytes {rec.out_bytes}, expected {exp.out_bytes}")
        if exp.irq:
            st.irq_pending = True
        if rec.status != ST_OK:
            st.last_err_status = rec.status
            if st.halt_on_err:
                st.halted = True
        return exp, errors

    def record_lost(self, q, index, write_status):
        """The record of descriptor `index` was not written: its write answered with an error.

        Programming guide, "Failed completion record": CQ_TAIL still advances, so the slot and
        phase move on; the failure sets IRQ_STATUS.CQ[q] and ERR and LAST_ERR, and halts the
        queue whatever HALT_ON_ERR says. Returns the descriptor's expectation.
        """
        st = self.queues[q]
        st.cq_written += 1
        exp = st.outstanding.pop(index)
        st.irq_pending = True
        st.last_err_status = write_status
        st.halted = True
        return exp

    def halt_point(self, q, first):
        """After a halt on queue q, the first index from `first` whose descriptor has no
        record yet: the descriptors before it were handed on and completed, the ones from it
        to the tail must still be waiting (SQ_HEAD names it). Returns (index, list of indices
        after it that completed anyway: each one is an error)."""
        st = self.queues[q]
        index = first
        while index != st.sq_tail and index not in st.outstanding:
            index = (index + 1) % st.sq_size
        stray = []
        probe = index
        while probe != st.sq_tail:
            if probe not in st.outstanding:
                stray.append(probe)
            probe = (probe + 1) % st.sq_size
        return index, stray

    def outstanding(self, q):
        return dict(self.queues[q].outstanding)

    def all_done(self):
        return all(not st.outstanding and not st.reused for st in self.queues)

    # ---- halt-on-error and restart ----------------------------------------------------------
    def halt_at(self, q, sq_head):
        """The queue halted with SQ_HEAD = sq_head: descriptors from sq_head up to the tail were
        not handed to the dispatcher and must not complete until the queue restarts.

        Returns the expectations that were set aside (in submission order).
        """
        st = self.queues[q]
        held = []
        index = sq_head
        while index != st.sq_tail:
            exp = st.outstanding.pop(index, None)
            if exp is not None:
                held.append(exp)
            index = (index + 1) % st.sq_size
        return held

    def restart(self, q, held):
        """RESTART: the descriptors set aside by halt_at complete again (predicted anew)."""
        st = self.queues[q]
        st.halted = False
        for exp in held:
            st.outstanding[exp.sq_index] = self.predict(q, exp.sq_index, exp.desc)


# -------------------------------------------------------------------------------------------------
# Keyed modes
# -------------------------------------------------------------------------------------------------
def ref_mac(mode, key, msg, out_len, s_str=b"", n_str=b"KMAC"):
    """HMAC-SHA2 (FIPS 198-1) or KMAC/KMACXOF (NIST SP 800-185 section 4) output bytes."""
    if mode in SHA2_MODES:
        return bytes(hm.hmac_bytes(mode, bytes(key), bytes(msg), out_len))
    return bytes(hm.kmac_bytes(mode, bytes(key), bytes(msg), out_len, bytes(n_str),
                               bytes(s_str)))
