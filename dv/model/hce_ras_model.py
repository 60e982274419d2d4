"""Reference model of the Abacus-HCE RAS unit and of the error paths of the queues.

Written from the RAS unit microarchitecture (doc/ras.rst: error sources, the error word and
the error log record, event intake, the error log, counters, interrupt causes, scrubbing and
its delay bound, injection of the SECDED RAMs and of the parity groups, response time-outs
with quarantine, the register table, the acceptance per injection) and from the programming
model's "Errors, isolation and recovery" (statuses and detail, halt or continue with its bound,
completion slots reserved at hand-over, refused configuration writes, the failed completion
record, reset of one domain alone, the accounting of one record per descriptor).

A SECDED word is modelled as the set of its flipped codeword bits: none is clean, one is
corrected, two or more are uncorrectable (the guarantee of a single-error-correcting,
double-error-detecting code; the model does not compute syndromes, so it says nothing about
three or more flips, which the injectors never make). A parity word is modelled likewise: an
odd number of flips is detected, an even number is not.

What the model does not decide: cycle timing inside the units (it takes the order of events
as the test gives it), which job a "next access" falls on at the top level (the test tells the
model with hit(); the model says which outcomes are allowed), and the digests (the queue
model and the engine job model give them).

Use by the queue model (hce_queue_model.HceQueueModel, not changed here): submit() is to call
ledger.submitted(), predict() to pass its expectation through apply_hits() (after registering
its own predicted bus faults with axi_error(), so that their detail is expected), and observe()
to call on_record(); dv/model/test_ras_model.py uses the two models side by side meanwhile.
"""

from collections import deque
from dataclasses import dataclass, field, replace

try:  # imported as part of the dv.model package or with dv/model on the path
    from . import hce_queue_model as qm
except ImportError:  # pragma: no cover
    import hce_queue_model as qm

# ------------------------------------------------------------------------------------------
# Encodings of the shared package (status_e additions, ras_src_e, ras_class_e, par_grp_e,
# par_inj_e) and the widths of the RAS section
# ------------------------------------------------------------------------------------------
ST_OK = qm.ST_OK
ST_DESC_SLVERR = qm.ST_DESC_SLVERR
ST_DESC_DECERR = qm.ST_DESC_DECERR
ST_RD_SLVERR = qm.ST_RD_SLVERR
ST_RD_DECERR = qm.ST_RD_DECERR
ST_WR_SLVERR = qm.ST_WR_SLVERR
ST_WR_DECERR = qm.ST_WR_DECERR
ST_RD_TIMEOUT = qm.ST_RD_TIMEOUT
ST_WR_TIMEOUT = qm.ST_WR_TIMEOUT
ST_DESC_TIMEOUT = qm.ST_DESC_TIMEOUT
ST_CPL_SLVERR = qm.ST_CPL_SLVERR
ST_CPL_DECERR = qm.ST_CPL_DECERR
ST_CPL_TIMEOUT = qm.ST_CPL_TIMEOUT
ST_ECC_DESC = qm.ST_ECC_DESC
ST_ECC_RDBUF = qm.ST_ECC_RDBUF
ST_ECC_CTX = qm.ST_ECC_CTX
ST_ECC_KEY = qm.ST_ECC_KEY
ST_ECC_STACK = qm.ST_ECC_STACK
ST_ECC_WRBUF = qm.ST_ECC_WRBUF
ST_STATE_PARITY = qm.ST_STATE_PARITY
ST_ABORTED = qm.ST_ABORTED

RAS_SRC_NONE = 0
RAS_SRC_PREFETCH = 1
RAS_SRC_RDBUF = 2
RAS_SRC_WRBUF = 3
RAS_SRC_CTX = 4
RAS_SRC_KEY = 5
RAS_SRC_STACK = 6
RAS_SRC_ERRLOG = 7
RAS_SRC_BANK = 8
RAS_SRC_CHAIN = 9
RAS_SRC_BLKBUF = 10
RAS_SRC_PRECOMP = 11
RAS_SRC_CONST = 12
RAS_SRC_CAPTURE = 13
RAS_SRC_AXI_DESC = 16
RAS_SRC_AXI_RD = 17
RAS_SRC_AXI_WR = 18
RAS_SRC_AXI_CPL = 19
RAS_SRC_ERESET = 20

RAM_SOURCES = (RAS_SRC_PREFETCH, RAS_SRC_RDBUF, RAS_SRC_WRBUF, RAS_SRC_CTX, RAS_SRC_KEY,
               RAS_SRC_STACK, RAS_SRC_ERRLOG)
PARITY_SOURCES = (RAS_SRC_BANK, RAS_SRC_CHAIN, RAS_SRC_BLKBUF, RAS_SRC_PRECOMP, RAS_SRC_CONST,
                  RAS_SRC_CAPTURE)
AXI_SOURCES = (RAS_SRC_AXI_DESC, RAS_SRC_AXI_RD, RAS_SRC_AXI_WR, RAS_SRC_AXI_CPL)
SRC_NAMES = {RAS_SRC_NONE: "NONE", RAS_SRC_PREFETCH: "PREFETCH", RAS_SRC_RDBUF: "RDBUF",
             RAS_SRC_WRBUF: "WRBUF", RAS_SRC_CTX: "CTX", RAS_SRC_KEY: "KEY",
             RAS_SRC_STACK: "STACK", RAS_SRC_ERRLOG: "ERRLOG", RAS_SRC_BANK: "BANK",
             RAS_SRC_CHAIN: "CHAIN", RAS_SRC_BLKBUF: "BLKBUF", RAS_SRC_PRECOMP: "PRECOMP",
             RAS_SRC_CONST: "CONST", RAS_SRC_CAPTURE: "CAPTURE", RAS_SRC_AXI_DESC: "AXI_DESC",
             RAS_SRC_AXI_RD: "AXI_RD", RAS_SRC_AXI_WR: "AXI_WR", RAS_SRC_AXI_CPL: "AXI_CPL",
             RAS_SRC_ERESET: "ERESET"}

RAS_CLASS_NONE = 0
RAS_CLASS_CORR = 1
RAS_CLASS_UNCORR = 2
RAS_CLASS_PARITY = 3
RAS_CLASS_SLVERR = 4
RAS_CLASS_DECERR = 5
RAS_CLASS_TIMEOUT = 6
RAS_CLASS_RESET = 7

PAR_GRP_BANK = 0
PAR_GRP_CHAIN = 1
PAR_GRP_BLKBUF = 2
PAR_GRP_PRECOMP = 3
PAR_GRP_CONST = 4
PAR_GRP_CAPTURE = 5
PAR_INJ_CHECK = 0
PAR_INJ_DATA = 1
PAR_INJ_TWO = 2

ADDR_MASK = (1 << 16) - 1     # error word bits 15:0, the address
RAS_CNT_MAX = (1 << 16) - 1
RAS_TS_MASK = (1 << 32) - 1
RAS_SEQ_MASK = (1 << 16) - 1
RAS_LOG_DEPTH = 32
RAS_LOG_DATA_W = 96
PREFETCH_BANK_STRIDE = 1 << 12   # model address of bank b: word + b * stride
SRC_FIFO_DEPTH = 2            # per-source event FIFO ahead of the log's arbiter
SCRUB_MIN_INTERVAL = 16
SCRUB_DELAY_MAX = 1           # cycles a job transfer waits for the scrubber, at most
JOB_WINDOW = 16               # hce_qmgr JobWindow
CAUSE_BITS = ("UNCORR", "PARITY", "AXI", "TIMEOUT", "CPL_FAIL", "LOG_OVF", "CORR_THRESH",
              "SCRUB_UNCORR", "AXI_STUCK", "ERESET", "LOG_ECC")
CAUSE = {name: 1 << i for i, name in enumerate(CAUSE_BITS)}
CAUSE_ALL = (1 << len(CAUSE_BITS)) - 1

# Job status of an uncorrectable word or a parity error, per source.
SRC_UNCORR_STATUS = {RAS_SRC_PREFETCH: ST_ECC_DESC, RAS_SRC_RDBUF: ST_ECC_RDBUF,
                     RAS_SRC_WRBUF: ST_ECC_WRBUF, RAS_SRC_CTX: ST_ECC_CTX,
                     RAS_SRC_KEY: ST_ECC_KEY, RAS_SRC_STACK: ST_ECC_STACK}
# Job status of an AXI response class, per bus phase.
AXI_STATUS = {
    RAS_SRC_AXI_DESC: {RAS_CLASS_SLVERR: ST_DESC_SLVERR, RAS_CLASS_DECERR: ST_DESC_DECERR,
                       RAS_CLASS_TIMEOUT: ST_DESC_TIMEOUT},
    RAS_SRC_AXI_RD: {RAS_CLASS_SLVERR: ST_RD_SLVERR, RAS_CLASS_DECERR: ST_RD_DECERR,
                     RAS_CLASS_TIMEOUT: ST_RD_TIMEOUT},
    RAS_SRC_AXI_WR: {RAS_CLASS_SLVERR: ST_WR_SLVERR, RAS_CLASS_DECERR: ST_WR_DECERR,
                     RAS_CLASS_TIMEOUT: ST_WR_TIMEOUT},
    RAS_SRC_AXI_CPL: {RAS_CLASS_SLVERR: ST_CPL_SLVERR, RAS_CLASS_DECERR: ST_CPL_DECERR,
                      RAS_CLASS_TIMEOUT: ST_CPL_TIMEOUT},
}

# Status precedence ("Status codes": descriptor, read, engine, write), lower ranks first.
_PHASE_DESC = (ST_DESC_SLVERR, ST_DESC_DECERR, ST_DESC_TIMEOUT, ST_ECC_DESC)
_PHASE_READ = (ST_RD_SLVERR, ST_RD_DECERR, ST_RD_TIMEOUT, ST_ECC_RDBUF)
_PHASE_ENGINE = (ST_STATE_PARITY, ST_ECC_KEY, ST_ECC_CTX, ST_ECC_STACK, ST_ABORTED)
_PHASE_WRITE = (ST_WR_SLVERR, ST_WR_DECERR, ST_WR_TIMEOUT, ST_ECC_WRBUF)


def status_phase(status):
    """0 descriptor, 1 read, 2 engine, 3 write; None for ST_OK."""
    for rank, group in enumerate((_PHASE_DESC, _PHASE_READ, _PHASE_ENGINE, _PHASE_WRITE)):
        if status in group:
            return rank
    return None if status == ST_OK else 2


def first_status(statuses):
    """The status of a job hit by several errors: the first by phase, then as given."""
    errs = [s for s in statuses if s != ST_OK]
    if not errs:
        return ST_OK
    return min(errs, key=status_phase)


def secded_check_bits(data_w):
    """hce_pkg::secded_check_bits: the smallest r with 2^(r-1) >= data_w + r."""
    r = 2
    while (1 << (r - 1)) < data_w + r:
        r += 1
    return r


# ------------------------------------------------------------------------------------------
# Protected RAMs and their codewords
# ------------------------------------------------------------------------------------------
@dataclass(frozen=True)
class RamInfo:
    src: int
    name: str
    data_w: int
    depth: int           # words of one instance (bank, source or core)
    instances: int       # banks (prefetch), sources (write buffer), cores (stack), else 1
    clock: str           # "aclk" or "eclk"
    scrubbed: bool

    @property
    def code_w(self):
        return self.data_w + secded_check_bits(self.data_w)


def ram_table(cfg):
    """The seven SECDED RAMs of a configuration (doc/ras.rst, "Injection")."""
    bus = cfg.axi_data_w
    prefetch_banks = qm.DESC_BYTES * 8 // bus
    rd_slots = cfg.rd_buf_bytes // (16 * cfg.axi_bytes)
    return {
        RAS_SRC_PREFETCH: RamInfo(RAS_SRC_PREFETCH, "PREFETCH", bus, 4 * cfg.num_queues,
                                  prefetch_banks, "aclk", True),
        RAS_SRC_RDBUF: RamInfo(RAS_SRC_RDBUF, "RDBUF", bus + 2, 16 * rd_slots, 1, "aclk",
                               False),
        RAS_SRC_WRBUF: RamInfo(RAS_SRC_WRBUF, "WRBUF", 72, 32, 1 + cfg.num_cores, "aclk",
                               False),
        RAS_SRC_CTX: RamInfo(RAS_SRC_CTX, "CTX", 64, 64 * cfg.num_ctx, 1, "eclk", True),
        RAS_SRC_KEY: RamInfo(RAS_SRC_KEY, "KEY", 64, 16 * cfg.num_keys, 1, "eclk", True),
        RAS_SRC_STACK: RamInfo(RAS_SRC_STACK, "STACK", 64,
                               cfg.tree_stack_depth // cfg.num_cores, cfg.num_cores, "eclk",
                               True),
        RAS_SRC_ERRLOG: RamInfo(RAS_SRC_ERRLOG, "ERRLOG", RAS_LOG_DATA_W, RAS_LOG_DEPTH, 1,
                                "aclk", False),
    }


def classify(flips):
    """SECDED outcome of a word with this set of flipped codeword bits."""
    n = len(flips)
    return RAS_CLASS_NONE if n == 0 else RAS_CLASS_CORR if n == 1 else RAS_CLASS_UNCORR


def _flip(flips, positions):
    out = set(flips)
    for p in positions:
        out ^= {p}
    return frozenset(out)


# ------------------------------------------------------------------------------------------
# Error word and error log record
# ------------------------------------------------------------------------------------------
@dataclass(frozen=True)
class ErrWord:
    """hce_pkg::ras_err_word_t: the completion record's detail and log record word 0."""
    src: int = RAS_SRC_NONE
    cls: int = RAS_CLASS_NONE
    core: int = 0
    queue: int = 0
    job_valid: bool = False
    addr: int = 0

    def pack(self):
        assert 0 <= self.addr < 1 << 16 and 0 <= self.core < 4 and 0 <= self.queue < 8
        return (self.src << 27 | self.cls << 24 | self.queue << 19 | int(self.job_valid) << 18
                | self.core << 16 | self.addr)

    @classmethod
    def unpack(cls, word):
        assert (word >> 22) & 3 == 0, "error word bits 23:22 must be zero"
        return cls((word >> 27) & 0x1F, (word >> 24) & 7, (word >> 16) & 3, (word >> 19) & 7,
                   bool((word >> 18) & 1), word & 0xFFFF)

    def describe(self):
        job = f" q{self.queue}" if self.job_valid else ""
        return (f"{SRC_NAMES.get(self.src, self.src)}/{self.cls} core{self.core}{job} "
                f"addr=0x{self.addr:x}")


@dataclass(frozen=True)
class LogRecord:
    """hce_pkg::ras_log_rec_t, three CSR words."""
    err: ErrWord
    sq_index: int = 0
    seq: int = 0
    time_stamp: int = 0

    def words(self):
        return (self.err.pack(), (self.seq & RAS_SEQ_MASK) << 16 | self.sq_index,
                self.time_stamp & RAS_TS_MASK)

    @classmethod
    def from_words(cls, w0, w1, w2):
        return cls(ErrWord.unpack(w0), w1 & 0xFFFF, w1 >> 16, w2)


@dataclass(frozen=True)
class RasEvent:
    """hce_pkg::ras_event_t."""
    err: ErrWord
    sq_index: int = 0
    scrub: bool = False


def uncorr_status(src):
    return SRC_UNCORR_STATUS.get(src)


def status_of(err):
    """Job status that an error word gives its job (None: the error ends no job)."""
    if err.cls == RAS_CLASS_CORR:
        return ST_OK
    if err.src in SRC_UNCORR_STATUS and err.cls == RAS_CLASS_UNCORR:
        return SRC_UNCORR_STATUS[err.src]
    if err.src in PARITY_SOURCES and err.cls == RAS_CLASS_PARITY:
        return ST_STATE_PARITY
    if err.src in AXI_STATUS and err.cls in AXI_STATUS[err.src]:
        return AXI_STATUS[err.src][err.cls]
    if err.src == RAS_SRC_ERESET and err.cls == RAS_CLASS_RESET:
        return ST_ABORTED
    return None


# ------------------------------------------------------------------------------------------
# Injectors
# ------------------------------------------------------------------------------------------
@dataclass
class Injector:
    """INJ_<RAM>: one-shot flip of one or two codeword bits on the next write or read."""
    code_w: int
    armed: bool = False
    on_read: bool = False
    double: bool = False
    bit0: int = 0
    bit1: int = 0
    done: bool = False

    def write_reg(self, arm=None, on_read=None, double=None, bit0=None, bit1=None,
                  clear_done=False):
        """A CSR write: ignored while armed, except a disarm (arm=False)."""
        if clear_done:
            self.done = False
        if self.armed:
            if arm is False:
                self.armed = False
            return
        for name, val in (("on_read", on_read), ("double", double), ("bit0", bit0),
                          ("bit1", bit1)):
            if val is not None:
                setattr(self, name, val)
        if arm:
            self.armed = True

    def positions(self):
        bits = {self.bit0} | ({self.bit1} if self.double else set())
        return frozenset(b for b in bits if b < self.code_w)

    def take(self, is_read):
        """The access of this kind happens: returns the flipped positions (empty if none)."""
        if not self.armed or self.on_read != is_read:
            return frozenset()
        self.armed = False
        self.done = True
        return self.positions()


PARITY_GROUPS = {
    # group: (words, half parity, source)
    PAR_GRP_BANK: (25, False, RAS_SRC_BANK),
    PAR_GRP_CHAIN: (8, True, RAS_SRC_CHAIN),
    PAR_GRP_BLKBUF: (21, True, RAS_SRC_BLKBUF),
    PAR_GRP_PRECOMP: (2, True, RAS_SRC_PRECOMP),
    PAR_GRP_CONST: (1, True, RAS_SRC_CONST),
    PAR_GRP_CAPTURE: (21, True, RAS_SRC_CAPTURE),
}
# Address field bit that marks the upper 32-bit half (doc/ras.rst, "Error sources").
_HALF_BIT = {PAR_GRP_CHAIN: 4, PAR_GRP_BLKBUF: 5, PAR_GRP_PRECOMP: 4, PAR_GRP_CONST: 8,
             PAR_GRP_CAPTURE: 5}


def parity_detects(flips_in_word):
    """Even parity finds an odd number of flipped bits in one parity word, no even number."""
    return flips_in_word % 2 == 1


def parity_addr(group, word, half):
    """Address field of a parity error word (half: 0 lower, 1 upper 32-bit half)."""
    if group == PAR_GRP_BANK:
        return word
    return word | (half << _HALF_BIT[group])


@dataclass
class ParityInjector:
    """INJ_PAR[c]: one-shot parity fault at the next write of the chosen word(s)."""
    armed: bool = False
    group: int = PAR_GRP_BANK
    kind: int = PAR_INJ_CHECK
    word0: int = 0
    word1: int = 0
    bit: int = 0
    done: bool = False

    def arm(self, group, kind, word0, bit=0, word1=0):
        if not self.armed:
            self.group, self.kind, self.word0, self.word1, self.bit = group, kind, word0, word1, \
                bit
            self.armed = True

    def valid(self):
        """Fields inside the group; otherwise the injection never applies (DONE stays 0)."""
        words, half, _ = PARITY_GROUPS[self.group]
        words_ok = self.word0 < words and (self.kind != PAR_INJ_TWO or self.word1 < words)
        return words_ok and 0 <= self.bit < 64 and self.kind in (PAR_INJ_CHECK, PAR_INJ_DATA,
                                                                  PAR_INJ_TWO)

    def faults(self):
        """[(word, half)] of the parity words made faulty; each has exactly one flip."""
        _, half_parity, _ = PARITY_GROUPS[self.group]
        half = (self.bit >> 5) & 1 if half_parity else 0
        words = [self.word0] + ([self.word1] if self.kind == PAR_INJ_TWO else [])
        return [(w, half) for w in dict.fromkeys(words)]

    def take_write(self, group, word):
        """A write of `word` of `group` in this core: returns the faults it stores."""
        if not self.armed or group != self.group or not self.valid():
            return []
        if word not in (self.word0, self.word1 if self.kind == PAR_INJ_TWO else self.word0):
            return []
        self.armed = False
        self.done = True
        return self.faults()


def parity_lanes_ended(group, half, dual):
    """Job lanes a parity error ends: in dual-lane mode a bank lane holds both job lanes,
    every other group's half belongs to one lane; a whole-core job is lane 0."""
    if not dual:
        return {0}
    if group == PAR_GRP_BANK:
        return {0, 1}
    return {half}


def parity_word_used(group, word, keccak, rate_lanes=17, out_words=4):
    """Whether a pass reads (and so checks) the word: the unused ones hide an injection."""
    if group == PAR_GRP_BANK:
        return word < 25 if keccak else word < 24
    if group == PAR_GRP_CHAIN:
        return not keccak and word < 8
    if group == PAR_GRP_BLKBUF:
        return word < (rate_lanes if keccak else 16)
    if group == PAR_GRP_PRECOMP:
        return not keccak and word < 2
    if group == PAR_GRP_CONST:
        return word == 0
    return word < out_words


# ------------------------------------------------------------------------------------------
# Counters, cause register, error log
# ------------------------------------------------------------------------------------------
def _sat(value):
    return min(value, RAS_CNT_MAX)


@dataclass
class Counters:
    corr: dict = field(default_factory=lambda: {s: 0 for s in RAM_SOURCES})
    uncorr: dict = field(default_factory=lambda: {s: 0 for s in RAM_SOURCES})
    parity: int = 0
    axi: int = 0
    timeout: int = 0

    def count(self, err):
        if err.src in RAM_SOURCES and err.cls == RAS_CLASS_CORR:
            self.corr[err.src] = _sat(self.corr[err.src] + 1)
        elif err.src in RAM_SOURCES and err.cls == RAS_CLASS_UNCORR:
            self.uncorr[err.src] = _sat(self.uncorr[err.src] + 1)
        elif err.cls == RAS_CLASS_PARITY:
            self.parity = _sat(self.parity + 1)
        elif err.cls in (RAS_CLASS_SLVERR, RAS_CLASS_DECERR):
            self.axi = _sat(self.axi + 1)
        elif err.cls == RAS_CLASS_TIMEOUT:
            self.timeout = _sat(self.timeout + 1)

    def clear(self):
        self.__init__()

    def cnt_reg(self, src):
        return self.uncorr[src] << 16 | self.corr[src]


class ErrorLog:
    """The error log FIFO: per-source event FIFOs, 32 records in SECDED storage, the head
    register, overflow flag and count, sequence numbers, and the log's own ECC."""

    def __init__(self, code_w):
        self.inj = Injector(code_w)
        self.reset()

    def reset(self):
        self.records = deque()       # (LogRecord, flips) in log order; head register first
        self.overflow = False
        self.ovf_count = 0
        self.seq = 0
        self.src_fifo = {}           # src -> deque of events waiting for the arbiter
        self.head_flips = None       # flips seen by the head register's read (or None)

    def offer(self, ev):
        """An event that is logged reaches its source FIFO; False if dropped there."""
        q = self.src_fifo.setdefault(ev.err.src, deque())
        if len(q) >= SRC_FIFO_DEPTH:
            self._drop()
            return False
        q.append(ev)
        return True

    def _drop(self):
        self.overflow = True
        self.ovf_count = _sat(self.ovf_count + 1)

    def drain(self, time_stamp, order=None):
        """Move every waiting event into the log in round-robin order of the sources (one per
        cycle: time stamps advance by one per record). Returns the records written."""
        written = []
        srcs = sorted(self.src_fifo) if order is None else list(order)
        t = time_stamp
        while any(self.src_fifo.get(s) for s in srcs):
            for s in srcs:
                if self.src_fifo.get(s):
                    ev = self.src_fifo[s].popleft()
                    rec = self._write(ev, t)
                    if rec is not None:
                        written.append(rec)
                    t += 1
        return written

    def _write(self, ev, time_stamp):
        seq = self.seq
        self.seq = (self.seq + 1) & RAS_SEQ_MASK
        if len(self.records) >= RAS_LOG_DEPTH:
            self._drop()
            return None
        rec = LogRecord(ev.err, ev.sq_index, seq, time_stamp & RAS_TS_MASK)
        self.records.append((rec, self.inj.take(is_read=False)))
        return rec

    @property
    def level(self):
        return len(self.records)

    def head(self, counters, cause_set):
        """Load the head register (the RAM read): (record, head_uncorr) or None. The log's
        own errors are counted once per load, never logged."""
        if not self.records:
            return None
        rec, flips = self.records[0]
        if self.head_flips is None:
            self.head_flips = _flip(flips, self.inj.take(is_read=True))
            cls = classify(self.head_flips)
            if cls != RAS_CLASS_NONE:
                counters.count(ErrWord(RAS_SRC_ERRLOG, cls))
            if cls == RAS_CLASS_UNCORR:
                cause_set(CAUSE["LOG_ECC"])
        return rec, classify(self.head_flips) == RAS_CLASS_UNCORR

    def pop(self):
        """ERRLOG_POP: ignored while the head register is empty (VALID = 0)."""
        if self.records and self.head_flips is not None:
            self.records.popleft()
            self.head_flips = None

    def clear(self):
        """RAS_CTRL.LOG_CLEAR: empties the log, clears OVERFLOW and OVF_COUNT, keeps seq."""
        seq = self.seq
        self.reset()
        self.seq = seq


# ------------------------------------------------------------------------------------------
# A SECDED RAM as the RAS unit sees it
# ------------------------------------------------------------------------------------------
class RamModel:
    """Words of one protected RAM: value and flipped codeword bits, with its injector."""

    def __init__(self, info):
        self.info = info
        self.words = {}              # addr -> (value, flips)
        self.inj = Injector(info.code_w)

    def write(self, addr, value=0):
        self.words[addr] = (value, self.inj.take(is_read=False))

    def read(self, addr):
        """(value, class) of a read; a read injection affects this read only."""
        value, flips = self.words.get(addr, (0, frozenset()))
        return value, classify(_flip(flips, self.inj.take(is_read=True)))

    def write_group(self, addrs, value=0):
        """One access that writes several words together (the prefetch buffer's banks of one
        descriptor): one injection puts the same flips in every word."""
        flips = self.inj.take(is_read=False)
        for a in addrs:
            self.words[a] = (value, flips)

    def read_group(self, addrs):
        """One access that reads several words together: (worst class, index of the first
        word with it)."""
        flips = self.inj.take(is_read=True)
        worst, first = RAS_CLASS_NONE, 0
        for i, a in enumerate(addrs):
            cls = classify(_flip(self.words.get(a, (0, frozenset()))[1], flips))
            if cls > worst:
                worst, first = cls, i
        return worst, first

    def stored_class(self, addr):
        return classify(self.words.get(addr, (0, frozenset()))[1])

    def fix(self, addr):
        value, _ = self.words[addr]
        self.words[addr] = (value, frozenset())


# ------------------------------------------------------------------------------------------
# Scrubbing
# ------------------------------------------------------------------------------------------
def scrub_interval_of(reg_value):
    """SCRUB_CTRL.INTERVAL as the sequencer uses it (0: off)."""
    return 0 if reg_value == 0 else max(reg_value, SCRUB_MIN_INTERVAL)


def scrub_pass_cycles_max(depth_words, interval):
    """Upper bound of one pass over a RAM of depth_words words."""
    return depth_words * scrub_interval_of(interval)


def scrub_job_delay_max(transfers):
    """Cycles a job with this many transfers on a scrubbed RAM waits for the scrubber."""
    return transfers * SCRUB_DELAY_MAX


class ScrubPortModel:
    """Cycle model of one single-port RAM shared by job transfers and the scrubber, under the
    arbitration rule of doc/ras.rst ("Bound on the delay of a job"): a scrub access is granted
    only in a cycle with no job request, holds the port for one cycle (read, then possibly a
    write-back), and a granted transfer keeps the port to its end."""

    def __init__(self, interval, writeback_rate=0.0, rng=None):
        self.interval = scrub_interval_of(interval)
        self.writeback_rate = writeback_rate
        self.rng = rng
        self.cycle = 0
        self.busy_until = 0          # the port is held through this cycle (exclusive end)
        self.next_scrub = 0          # earliest cycle of the next scrub read
        self.pending_writeback = False
        self.scrub_cycles = 0
        self.max_wait = 0

    def run(self, requests, horizon):
        """requests: sorted list of (arrival cycle, transfer length). Returns per-request
        waits (grant cycle minus the earliest grant without a scrubber)."""
        waits = []
        queue = deque(requests)
        waiting = deque()
        free_at_no_scrub = 0         # when the port would be free without the scrubber
        for cyc in range(horizon):
            while queue and queue[0][0] <= cyc:
                waiting.append(queue.popleft())
            if cyc < self.busy_until:
                continue
            if waiting:
                arrival, length = waiting.popleft()
                ideal = max(arrival, free_at_no_scrub)
                free_at_no_scrub = ideal + length
                waits.append(cyc - ideal)
                self.busy_until = cyc + length
                continue
            if self.interval and self.pending_writeback:
                self.pending_writeback = False
                self.scrub_cycles += 1
                self.busy_until = cyc + 1
            elif self.interval and cyc >= self.next_scrub:
                self.scrub_cycles += 1
                self.busy_until = cyc + 1
                self.next_scrub = cyc + self.interval
                if self.rng is not None and self.rng.random() < self.writeback_rate:
                    self.pending_writeback = True
        self.max_wait = max(waits, default=0)
        return waits


# ------------------------------------------------------------------------------------------
# Response time-outs and quarantine
# ------------------------------------------------------------------------------------------
class TimeoutModel:
    """TIMEOUT_CTRL, the per-slot tick counters and the quarantine of late IDs."""

    def __init__(self, cfg, rd_limit=0xFF, wr_limit=0xFF, prescale=0xC):
        self.cfg = cfg
        self.rd_limit, self.wr_limit, self.prescale = rd_limit, wr_limit, prescale
        self.rd_quar = 0
        self.wr_quar = 0
        self.stuck = False

    @property
    def rd_quar_max(self):
        slots = self.cfg.rd_buf_bytes // (16 * self.cfg.axi_bytes)
        return slots - (1 + 2 * self.cfg.num_cores)

    @property
    def wr_quar_max(self):
        return self.cfg.wr_outstanding - 1

    def window(self, is_write):
        """(least, most) aclk cycles from the last progress to the time-out; None if off.

        A read burst times out between RD_LIMIT - 1 and RD_LIMIT ticks after its last beat; a
        write burst between WR_LIMIT and WR_LIMIT + 1 ticks after the later of its AW and WLAST
        handshakes, whose first tick only arms the count (RAS unit microarchitecture,
        "Response time-outs")."""
        limit = self.wr_limit if is_write else self.rd_limit
        if limit == 0:
            return None
        tick = 1 << self.prescale
        if is_write:
            return (limit * tick, (limit + 1) * tick)
        return ((limit - 1) * tick, limit * tick)

    def times_out(self, silent_cycles, is_write):
        """'no', 'maybe' (inside the tick uncertainty) or 'yes'."""
        win = self.window(is_write)
        if win is None or silent_cycles < win[0]:
            return "no"
        return "yes" if silent_cycles >= win[1] else "maybe"

    def quarantine(self, is_write):
        """A burst timed out: its ID is held. Returns True if the block stays usable."""
        if is_write:
            self.wr_quar += 1
            room = self.wr_quar <= self.wr_quar_max
        else:
            self.rd_quar += 1
            room = self.rd_quar <= self.rd_quar_max
        if not room:
            self.stuck = True
        return room

    def late_response(self, is_write):
        if is_write:
            assert self.wr_quar > 0
            self.wr_quar -= 1
        else:
            assert self.rd_quar > 0
            self.rd_quar -= 1


# ------------------------------------------------------------------------------------------
# Queue isolation: completion slots, halt, restart, refused writes, failed records
# ------------------------------------------------------------------------------------------
def halt_after_max(cfg):
    """Descriptors after the failing one still in flight at its error strobe, at most."""
    return min(2 * cfg.num_cores + 6, JOB_WINDOW - 1)


HALT_LATENCY = 2  # no descriptor of a halted queue is handed on from this cycle after the strobe


@dataclass
class QueueRas:
    """The RAS-relevant state of one queue in the queue manager."""
    cq_log2: int = 0
    enabled: bool = False
    halt_on_err: bool = False
    cq_tail: int = 0              # records written since the ring was set up
    cq_head: int = 0              # software's consumer count (same origin)
    reserved: set = field(default_factory=set)     # sq_index of jobs handed on, no record
    halted: bool = False
    halt_from: int | None = None  # first cycle in which no hand-over may happen
    last_err: int = 0
    cpl_fail: bool = False
    cpl_fail_cnt: int = 0
    cpl_fail_idx: tuple | None = None              # (completion slot, sq_index)
    cfg_refused: bool = False

    @property
    def cq_size(self):
        return 1 << self.cq_log2

    @property
    def used(self):
        return self.cq_tail - self.cq_head

    def cq_noroom(self):
        return self.used + len(self.reserved) >= self.cq_size - 1

    def busy(self):
        return bool(self.reserved)

    def may_hand_on(self, cycle=None):
        if not self.enabled or self.cq_noroom() or len(self.reserved) >= JOB_WINDOW:
            return False
        if self.halted and (cycle is None or self.halt_from is None or cycle >= self.halt_from):
            return False
        return True

    def hand_on(self, sq_index, cycle=None):
        if not self.may_hand_on(cycle):
            raise RuntimeError("descriptor handed on while the queue may not hand on")
        assert sq_index not in self.reserved
        self.reserved.add(sq_index)

    def error_strobe(self, cycle):
        """The early strobe of a job that ends with a status other than ST_OK."""
        if self.halt_on_err:
            self._halt(cycle)

    def _halt(self, cycle):
        if not self.halted:
            self.halted = True
            self.halt_from = cycle + HALT_LATENCY

    def complete(self, sq_index, status, write_ok=True, write_status=None, cycle=0):
        """The record of a job is written (or its write failed): returns (slot, phase)."""
        assert sq_index in self.reserved, f"record for sq_index {sq_index} without a slot"
        self.reserved.remove(sq_index)
        slot = self.cq_tail % self.cq_size
        phase = 1 - ((self.cq_tail >> self.cq_log2) & 1)
        self.cq_tail += 1
        if status != ST_OK:
            self.last_err = status
        if not write_ok:
            self.cpl_fail = True
            self.cpl_fail_cnt = min(self.cpl_fail_cnt + 1, 255)
            if self.cpl_fail_idx is None:
                self.cpl_fail_idx = (slot, sq_index)
            self.last_err = write_status
            self._halt(cycle)      # whatever HALT_ON_ERR says
        return slot, phase

    def consume(self, count=1):
        assert self.cq_head + count <= self.cq_tail
        self.cq_head += count

    def restart(self):
        self.halted = False
        self.halt_from = None
        self.cpl_fail = False
        self.cpl_fail_cnt = 0
        self.cpl_fail_idx = None

    def csr_write(self, reg, value):
        """SIZE, SQ_BASE_* and CQ_BASE_* writes: 'OKAY' or 'SLVERR' (refused, unchanged)."""
        if reg not in ("SIZE", "SQ_BASE_LO", "SQ_BASE_HI", "CQ_BASE_LO", "CQ_BASE_HI"):
            return "OKAY"
        if self.enabled or self.busy():
            self.cfg_refused = True
            return "SLVERR"
        if reg == "SIZE":
            self.cq_log2 = (value >> 8) & 0xF
            self.cq_tail = 0
            self.cq_head = 0
        return "OKAY"


def single_stream_blocks(queues, waiting):
    """The completion rule this specification replaces: records leave in one stream and the
    head waits for its ring's room. Returns True if the record at the head of `waiting` (a
    list of queue numbers in completion order) holds up a record of another queue."""
    if not waiting:
        return False
    head = queues[waiting[0]]
    full = head.used >= head.cq_size - 1
    return full and any(q != waiting[0] for q in waiting[1:])


# ------------------------------------------------------------------------------------------
# One record per descriptor
# ------------------------------------------------------------------------------------------
class JobLedger:
    """Descriptors submitted and what matched each: a record, a record-write failure report,
    or (after a bus-domain reset) the record of its resubmission."""

    def __init__(self):
        self.open = {}            # (q, sq_index) -> submission number
        self.count = 0
        self.matched = {}         # submission number -> how
        self.duplicates = []
        self.links = {}           # resubmission number -> original number

    def submitted(self, q, sq_index):
        key = (q, sq_index)
        if key in self.open:
            raise RuntimeError(f"queue {q} sq_index {sq_index} submitted again before its "
                               f"record")
        self.open[key] = self.count
        self.count += 1
        return self.open[key]

    def _match(self, q, sq_index, how):
        n = self.open.pop((q, sq_index), None)
        if n is None:
            self.duplicates.append((q, sq_index, how))
            return None
        self.matched[n] = how
        orig = self.links.get(n)
        if orig is not None:
            self.matched[orig] = "resubmitted"
        return n

    def record(self, q, sq_index):
        return self._match(q, sq_index, "record")

    def record_failure(self, q, sq_index):
        return self._match(q, sq_index, "failure")

    def bus_reset(self):
        """arst_ni alone: every open submission gets no record from the hardware."""
        dropped = dict(self.open)
        self.open.clear()
        return dropped              # (q, sq_index) -> submission number

    def resubmitted(self, orig_number, q, sq_index):
        n = self.submitted(q, sq_index)
        self.links[n] = orig_number
        return n

    def jobs_lost(self):
        """Descriptors submitted (resubmissions count with their original) minus those
        matched."""
        resubs = set(self.links)
        return sum(1 for n in range(self.count) if n not in resubs and n not in self.matched)

    def descriptors(self):
        return self.count - len(self.links)


# ------------------------------------------------------------------------------------------
# The RAS unit
# ------------------------------------------------------------------------------------------
class HceRasModel:
    """RAS unit of one hce_top instance: registers, counters, log, injectors, RAMs, parity,
    time-outs, queue isolation and the ledger."""

    def __init__(self, cfg):
        self.cfg = cfg
        self.rams_info = ram_table(cfg)
        self.rams = {src: RamModel(info) for src, info in self.rams_info.items()
                     if src != RAS_SRC_ERRLOG}
        self.log = ErrorLog(self.rams_info[RAS_SRC_ERRLOG].code_w)
        self.par_inj = [ParityInjector() for _ in range(cfg.num_cores)]
        self.queues = [QueueRas() for _ in range(cfg.num_queues)]
        self.ledger = JobLedger()
        self.timeouts = TimeoutModel(cfg)
        self.hits = {}              # (q, sq_index) -> [ErrWord] registered by the test
        self.desc_lost = set()      # (q, sq_index) whose descriptor bytes are not usable
        self.bus_reset()

    # ---- registers ------------------------------------------------------------------------
    def bus_reset(self):
        """arst_ni: the RAS unit's registers, counters and log."""
        self.time = 0
        self.log_corr = False
        self.cause = 0
        self.cause_en = CAUSE_ALL
        self.corr_thresh = 0
        self.scrub_enable = 0xF
        self.scrub_interval = 0x1000
        self.scrub_pass = 0
        self.scrub_fixed = 0
        self.irq_err = False
        self.counters = Counters()
        self.log.reset()
        self.timeouts = TimeoutModel(self.cfg)

    def set_cause(self, bits):
        newly = bits & ~self.cause
        self.cause |= bits
        if bits & self.cause_en:
            self.irq_err = True
        return newly

    def write_cause(self, value, set_bits=0):
        """RAS_CAUSE write of 1s to clear; a set in the same cycle wins."""
        self.cause &= ~value
        if set_bits:
            self.set_cause(set_bits)

    def read_reg(self, name):
        if name == "RAS_CTRL":
            return int(self.log_corr)
        if name == "RAS_CAUSE":
            return self.cause
        if name == "RAS_CAUSE_EN":
            return self.cause_en
        if name == "RAS_TIME":
            return self.time & RAS_TS_MASK
        if name == "ERRLOG_STATUS":
            head = self.log.head(self.counters, self.set_cause)
            uncorr = bool(head and head[1])
            return (self.log.level | int(head is not None) << 8 | int(uncorr) << 9
                    | int(self.log.overflow) << 10 | self.log.ovf_count << 16)
        if name.startswith("ERRLOG_HEAD"):
            head = self.log.head(self.counters, self.set_cause)
            return 0 if head is None else head[0].words()[int(name[-1])]
        if name == "CORR_THRESH":
            return self.corr_thresh
        if name == "SCRUB_CTRL":
            return self.scrub_enable | self.scrub_interval << 16
        if name == "SCRUB_STATUS":
            return self.scrub_pass | self.scrub_fixed << 16
        if name == "TIMEOUT_CTRL":
            t = self.timeouts
            return t.rd_limit | t.wr_limit << 8 | t.prescale << 16
        if name == "TIMEOUT_STATUS":
            t = self.timeouts
            return t.rd_quar | t.wr_quar << 8 | int(t.stuck) << 16
        if name == "PAR_CNT":
            return self.counters.parity
        if name == "AXI_CNT":
            return self.counters.axi | self.counters.timeout << 16
        for src in RAM_SOURCES:
            if name == "CNT_" + SRC_NAMES[src]:
                return self.counters.cnt_reg(src)
        raise KeyError(name)

    def write_reg(self, name, value):
        if name == "RAS_CTRL":
            self.log_corr = bool(value & 1)
            if value & 2:
                self.counters.clear()
            if value & 4:
                self.log.clear()
        elif name == "RAS_CAUSE":
            self.write_cause(value)
        elif name == "RAS_CAUSE_EN":
            self.cause_en = value & CAUSE_ALL
        elif name == "ERRLOG_STATUS":
            if value & (1 << 10):
                self.log.overflow = False
                self.log.ovf_count = 0
        elif name == "ERRLOG_POP":
            if value & 1:
                self.log.head(self.counters, self.set_cause)
                self.log.pop()
        elif name == "CORR_THRESH":
            self.corr_thresh = value & 0xFFFF
        elif name == "SCRUB_CTRL":
            self.scrub_enable = value & 0xF
            self.scrub_interval = value >> 16
        elif name == "SCRUB_STATUS":
            self.scrub_pass &= ~value & 0xF
            self.scrub_fixed &= ~(value >> 16) & 0xF
        elif name == "TIMEOUT_CTRL":
            self.timeouts.rd_limit = value & 0xFF
            self.timeouts.wr_limit = (value >> 8) & 0xFF
            self.timeouts.prescale = (value >> 16) & 0xF
        else:
            raise KeyError(name)

    def advance(self, cycles):
        self.time = (self.time + cycles) & RAS_TS_MASK

    # ---- events ---------------------------------------------------------------------------
    def event(self, err, sq_index=0, scrub=False):
        """One error event reaches the RAS unit (counted, logged, cause)."""
        self.counters.count(err)
        if err.cls == RAS_CLASS_CORR and err.src in RAM_SOURCES and self.corr_thresh \
                and self.counters.corr[err.src] >= self.corr_thresh:
            self.set_cause(CAUSE["CORR_THRESH"])
        cause = self._cause_of(err, scrub)
        if cause:
            self.set_cause(cause)
        if err.cls != RAS_CLASS_CORR or self.log_corr:
            if not self.log.offer(RasEvent(err, sq_index, scrub)):
                self.set_cause(CAUSE["LOG_OVF"])
        self.drain_log()

    def drain_log(self):
        before = self.log.ovf_count
        written = self.log.drain(self.time)
        self.advance(len(written))
        if self.log.ovf_count != before:
            self.set_cause(CAUSE["LOG_OVF"])
        return written

    @staticmethod
    def _cause_of(err, scrub):
        if err.cls == RAS_CLASS_UNCORR:
            return CAUSE["SCRUB_UNCORR"] if scrub else CAUSE["UNCORR"]
        if err.cls == RAS_CLASS_PARITY:
            return CAUSE["PARITY"]
        if err.src == RAS_SRC_AXI_CPL:
            return CAUSE["CPL_FAIL"] | (CAUSE["TIMEOUT"] if err.cls == RAS_CLASS_TIMEOUT
                                        else CAUSE["AXI"])
        if err.cls in (RAS_CLASS_SLVERR, RAS_CLASS_DECERR):
            return CAUSE["AXI"]
        if err.cls == RAS_CLASS_TIMEOUT:
            return CAUSE["TIMEOUT"]
        if err.cls == RAS_CLASS_RESET:
            return CAUSE["ERESET"]
        return 0

    # ---- RAM accesses ---------------------------------------------------------------------
    def ram_write(self, src, addr, value=0):
        self.rams[src].write(addr, value)

    def ram_read(self, src, addr, job=None, core=0):
        """A job's read of a RAM word: returns the class; reports the event. job: (q, index)
        or None."""
        _, cls = self.rams[src].read(addr)
        if cls != RAS_CLASS_NONE:
            err = ErrWord(src, cls, core, job[0] if job else 0, job is not None, addr)
            self.event(err, job[1] if job else 0)
            if job is not None and cls == RAS_CLASS_UNCORR:
                self.hit(job[0], job[1], err)
        return cls

    def prefetch_read(self, queue, slot, job):
        """The dispatch read of one descriptor: every bank read together, one report
        (bits 11:0 the bank word, bits 15:12 the first failing bank)."""
        ram = self.rams[RAS_SRC_PREFETCH]
        word = queue * 4 + slot
        banks = [word + b * PREFETCH_BANK_STRIDE for b in range(ram.info.instances)]
        cls, bank = ram.read_group(banks)
        if cls != RAS_CLASS_NONE:
            err = ErrWord(RAS_SRC_PREFETCH, cls, 0, job[0], True, word | bank << 12)
            self.event(err, job[1])
            if cls == RAS_CLASS_UNCORR:
                self.hit(job[0], job[1], err)
        return cls

    def prefetch_land(self, queue, slot):
        ram = self.rams[RAS_SRC_PREFETCH]
        word = queue * 4 + slot
        ram.write_group([word + b * PREFETCH_BANK_STRIDE for b in range(ram.info.instances)])

    # ---- scrubbing ------------------------------------------------------------------------
    SCRUB_BIT = {RAS_SRC_PREFETCH: 0, RAS_SRC_CTX: 1, RAS_SRC_KEY: 2, RAS_SRC_STACK: 3}

    def scrub_pass_over(self, src, eligible=lambda addr: True, changed=lambda addr: False,
                        core=0):
        """One pass of the scrubber over a RAM's written words. eligible(addr): the word is
        scrubbed; changed(addr): the word was read out or rewritten between the scrub read
        and the write-back (which is then cancelled). Returns (reads, fixed, left)."""
        if not (self.scrub_enable >> self.SCRUB_BIT[src]) & 1 or \
                scrub_interval_of(self.scrub_interval) == 0:
            return 0, [], []
        ram = self.rams[src]
        reads, fixed, left = 0, [], []
        for addr in sorted(ram.words):
            if not eligible(addr):
                continue
            reads += 1
            _, cls = ram.read(addr)
            if cls == RAS_CLASS_CORR:
                self.event(ErrWord(src, cls, core, 0, False, addr), scrub=True)
                if not changed(addr):
                    ram.fix(addr)
                    fixed.append(addr)
                    self.scrub_fixed |= 1 << self.SCRUB_BIT[src]
            elif cls == RAS_CLASS_UNCORR:
                self.event(ErrWord(src, cls, core, 0, False, addr), scrub=True)
                left.append(addr)
        self.scrub_pass |= 1 << self.SCRUB_BIT[src]
        return reads, fixed, left

    # ---- parity ---------------------------------------------------------------------------
    def par_write(self, core, group, word):
        """A write of a parity word in a core: returns the faults stored."""
        return self.par_inj[core].take_write(group, word)

    def par_error(self, core, group, word, half, job, dual=False, lane_jobs=None):
        """A stored fault is read by the pass: returns the jobs it ends. job: (q, index) of
        the whole-core job or of lane 0; lane_jobs: {lane: (q, index)} in dual-lane mode."""
        src = PARITY_GROUPS[group][2]
        ended = []
        lanes = parity_lanes_ended(group, half, dual)
        jobs = lane_jobs if dual else {0: job}
        for lane in sorted(lanes):
            j = jobs.get(lane)
            if j is None:
                continue
            err = ErrWord(src, RAS_CLASS_PARITY, core, j[0], True, parity_addr(group, word,
                                                                                half))
            self.event(err, j[1])
            self.hit(j[0], j[1], err)
            ended.append(j)
        return ended

    # ---- AXI errors, time-outs, engine reset ----------------------------------------------
    def axi_error(self, src, cls, job, axi_id=0, cpl_slot=None):
        """An error response or time-out of a bus phase for job (q, index)."""
        addr = cpl_slot if src == RAS_SRC_AXI_CPL else axi_id
        err = ErrWord(src, cls, 0, job[0], True, addr)
        if cls == RAS_CLASS_TIMEOUT:
            if not self.timeouts.quarantine(src in (RAS_SRC_AXI_WR, RAS_SRC_AXI_CPL)):
                self.set_cause(CAUSE["AXI_STUCK"])
        self.event(err, job[1])
        if src != RAS_SRC_AXI_CPL:
            self.hit(job[0], job[1], err)
        return err

    def engine_reset(self, in_flight):
        """erst_ni alone: in_flight is [(q, index, core)] of jobs on the engines."""
        for q, index, core in in_flight:
            err = ErrWord(RAS_SRC_ERESET, RAS_CLASS_RESET, core, q, True, core)
            self.event(err, index)
            self.hit(q, index, err)

    # ---- expected completions -------------------------------------------------------------
    def hit(self, q, sq_index, err, descriptor=False):
        """Register an error that falls on descriptor (q, sq_index). descriptor: the error is
        in the descriptor's own bytes (check 1: its fields are never used)."""
        self.hits.setdefault((q, sq_index), []).append(err)
        if descriptor or err.src in (RAS_SRC_AXI_DESC, RAS_SRC_PREFETCH):
            self.desc_lost.add((q, sq_index))

    def cpl_write_failed(self, q, sq_index, write_status, cycle=0):
        """The record of (q, sq_index) was not written: the queue's state, the cause, the log
        record naming the completion slot, and the ledger's failure report."""
        st = self.queues[q]
        slot = st.cq_tail % st.cq_size
        st.complete(sq_index, ST_OK, write_ok=False, write_status=write_status, cycle=cycle)
        if write_status == ST_ECC_WRBUF:
            err = ErrWord(RAS_SRC_WRBUF, RAS_CLASS_UNCORR, 0, q, True, slot)
        else:
            cls = {ST_CPL_SLVERR: RAS_CLASS_SLVERR, ST_CPL_DECERR: RAS_CLASS_DECERR,
                   ST_CPL_TIMEOUT: RAS_CLASS_TIMEOUT}[write_status]
            err = ErrWord(RAS_SRC_AXI_CPL, cls, 0, q, True, slot)
            if cls == RAS_CLASS_TIMEOUT and not self.timeouts.quarantine(True):
                self.set_cause(CAUSE["AXI_STUCK"])
        self.event(err, sq_index)
        self.set_cause(CAUSE["CPL_FAIL"])
        self.ledger.record_failure(q, sq_index)
        return slot

    def expected_error(self, q, sq_index):
        """(status, detail) the registered hits give the descriptor, or None."""
        errs = [e for e in self.hits.get((q, sq_index), []) if status_of(e) not in (None,
                                                                                   ST_OK)]
        if not errs:
            return None
        first = min(errs, key=lambda e: status_phase(status_of(e)))
        return status_of(first), first.pack()

    def apply_hits(self, q, sq_index, exp):
        """The queue model's expectation with the registered errors applied."""
        got = self.expected_error(q, sq_index)
        if got is None:
            return exp
        status, _ = got
        status = first_status([status, exp.status]) if exp.status != ST_OK else status
        if status == exp.status:
            return exp
        desc_lost = (q, sq_index) in self.desc_lost
        return replace(exp, status=status, out_bytes=0, output=b"",
                       tag=0 if desc_lost else exp.tag, opcode=0 if desc_lost else exp.opcode,
                       write_range=exp.write_range if status_phase(status) == 3 else None,
                       irq=True)

    def expected_detail(self, q, sq_index, status):
        """The record's detail for status: the error word of the job's first error. A
        descriptor whose bytes are unusable (a descriptor fetch's read error or ST_ECC_DESC)
        has address 0 in the detail, while its log record has the address (RAS unit
        microarchitecture, "Job identity")."""
        got = self.expected_error(q, sq_index)
        if got is None or got[0] != status:
            return 0
        if (q, sq_index) in self.desc_lost:
            return got[1] & ~ADDR_MASK
        return got[1]

    def on_record(self, q, rec, exp):
        """A record seen in queue q's ring: checks detail, updates the ledger and the queue's
        policy state. Returns a list of mismatch strings."""
        errors = []
        want = self.expected_detail(q, rec.sq_index, rec.status)
        if rec.detail != want:
            errors.append(f"detail 0x{rec.detail:08x}, expected 0x{want:08x}")
        if (q, rec.sq_index) in self.desc_lost and (rec.tag or rec.opcode):
            errors.append("a record of a descriptor with unusable bytes has a non-zero tag or "
                          "opcode")
        if self.ledger.record(q, rec.sq_index) is None:
            errors.append(f"second record for queue {q} sq_index {rec.sq_index}")
        return errors


# ------------------------------------------------------------------------------------------
# Injection plan and acceptance
# ------------------------------------------------------------------------------------------
@dataclass(frozen=True)
class InjectionCase:
    """One injection case of the top-level plan."""
    src: int                      # a RAM source, or a parity source
    flips: int = 1                # RAM: 1 or 2 bits
    on_read: bool = False         # RAM: next read instead of next write
    par_kind: int | None = None   # parity: PAR_INJ_*
    core: int = 0

    @property
    def is_parity(self):
        return self.src in PARITY_SOURCES

    def name(self):
        if self.is_parity:
            kind = {PAR_INJ_CHECK: "check", PAR_INJ_DATA: "data", PAR_INJ_TWO: "two"}
            return f"par_{SRC_NAMES[self.src].lower()}_{kind[self.par_kind]}_c{self.core}"
        return (f"{SRC_NAMES[self.src].lower()}_{'double' if self.flips == 2 else 'single'}_"
                f"{'rd' if self.on_read else 'wr'}")


@dataclass(frozen=True)
class InjectionExpectation:
    failed_jobs: int              # jobs that end with `status` (0, 1; 2 for a dual bank error)
    status: int                   # status of the failed job(s), ST_OK if none
    cls: int                      # class of the event(s)
    corr_min: int                 # CNT_<RAM>.CORR increase, at least
    uncorr: int                   # CNT_<RAM>.UNCORR increase, exactly (parity: PAR_CNT)
    log_records: int              # records in the log, at least (LOG_CORR = 0)
    cause: int                    # RAS_CAUSE bits set
    halts: bool                   # the failing job's queue halts


_PAR_SRC_GROUP = {src: grp for grp, (_, _, src) in PARITY_GROUPS.items()}


def expect(case, cfg, halt_on_err, dual=False):
    """What the case must give at the top level when the test makes a job read the word
    (doc/ras.rst, "Acceptance per injection")."""
    if case.is_parity:
        # One event per job lane ended: the first failing word of its pass.
        lanes = 2 if dual and case.src == RAS_SRC_BANK else 1
        return InjectionExpectation(lanes, ST_STATE_PARITY, RAS_CLASS_PARITY, 0, lanes, lanes,
                                    CAUSE["PARITY"], halt_on_err)
    # A prefetch buffer injection flips every bank word of one descriptor; the banks are read
    # together and report once, so every RAM counts one event per injected access.
    if case.flips == 1:
        return InjectionExpectation(0, ST_OK, RAS_CLASS_CORR, 1, 0, 0, 0, False)
    if case.src == RAS_SRC_ERRLOG:
        return InjectionExpectation(0, ST_OK, RAS_CLASS_UNCORR, 0, 1, 0, CAUSE["LOG_ECC"], False)
    return InjectionExpectation(1, SRC_UNCORR_STATUS[case.src], RAS_CLASS_UNCORR, 0, 1, 1,
                                CAUSE["UNCORR"], halt_on_err)


def injection_plan(cfg):
    """The suite's plan: every RAM with one and two bits on the next write and the next read
    (28 cases), every parity group with each kind (18 cases), cores in turn."""
    cases = [InjectionCase(src, flips, on_read) for src in RAM_SOURCES for flips in (1, 2)
             for on_read in (False, True)]
    n = 0
    for src in PARITY_SOURCES:
        for kind in (PAR_INJ_CHECK, PAR_INJ_DATA, PAR_INJ_TWO):
            cases.append(InjectionCase(src, par_kind=kind, core=n % cfg.num_cores))
            n += 1
    return cases


def required_injection_cases(cfg):
    """The specification's floor: two per protected RAM and two per parity group."""
    return 2 * (len(RAM_SOURCES) + len(PARITY_SOURCES))


def perf_lines(injections_run, submitted, matched, cfg):
    """The two PERF lines of the RAS tests, in the README's format."""
    return [f"PERF ras_injections_run {injections_run} cases limit "
            f"{required_injection_cases(cfg)}",
            f"PERF ras_jobs_lost {submitted - matched} descriptors limit 0"]


# ------------------------------------------------------------------------------------------
# Register table (doc/ras.rst, "Registers"): name, offset, [(lsb, width, access, reset)]
# ------------------------------------------------------------------------------------------
_INJ_FIELDS = [(0, 1, "RWA", 0), (1, 1, "RWA", 0), (2, 1, "RWA", 0), (3, 1, "W1C", 0),
               (8, 8, "RWA", 0), (16, 8, "RWA", 0)]
_CNT_FIELDS = [(0, 16, "RO", 0), (16, 16, "RO", 0)]
RAS_REGS = [
    ("RAS_CTRL", 0x100, [(0, 1, "RW", 0), (1, 1, "W1P", 0), (2, 1, "W1P", 0)]),
    ("RAS_CAUSE", 0x104, [(0, 11, "W1C", 0)]),
    ("RAS_CAUSE_EN", 0x108, [(0, 11, "RW", CAUSE_ALL)]),
    ("RAS_TIME", 0x10C, [(0, 32, "RO", 0)]),
    ("ERRLOG_STATUS", 0x110, [(0, 6, "RO", 0), (8, 1, "RO", 0), (9, 1, "RO", 0),
                              (10, 1, "W1C", 0), (16, 16, "RO", 0)]),
    ("ERRLOG_POP", 0x114, [(0, 1, "W1P", 0)]),
    ("ERRLOG_HEAD0", 0x118, [(0, 32, "RO", 0)]),
    ("ERRLOG_HEAD1", 0x11C, [(0, 32, "RO", 0)]),
    ("ERRLOG_HEAD2", 0x120, [(0, 32, "RO", 0)]),
    ("CORR_THRESH", 0x124, [(0, 16, "RW", 0)]),
    ("SCRUB_CTRL", 0x128, [(0, 4, "RW", 0xF), (16, 16, "RW", 0x1000)]),
    ("SCRUB_STATUS", 0x12C, [(0, 4, "W1C", 0), (16, 4, "W1C", 0)]),
    ("TIMEOUT_CTRL", 0x130, [(0, 8, "RW", 0xFF), (8, 8, "RW", 0xFF), (16, 4, "RW", 0xC)]),
    ("TIMEOUT_STATUS", 0x134, [(0, 5, "RO", 0), (8, 5, "RO", 0), (16, 1, "RO", 0)]),
] + [("CNT_" + SRC_NAMES[s], 0x140 + 4 * (s - 1), _CNT_FIELDS) for s in RAM_SOURCES] + [
    ("PAR_CNT", 0x15C, [(0, 16, "RO", 0)]),
    ("AXI_CNT", 0x160, [(0, 16, "RO", 0), (16, 16, "RO", 0)]),
] + [("INJ_" + SRC_NAMES[s], 0x180 + 4 * (s - 1), _INJ_FIELDS) for s in RAM_SOURCES] + [
    (f"INJ_PAR[{c}]", 0x1A0 + 4 * c, [(0, 1, "RWA", 0), (3, 1, "W1C", 0), (4, 3, "RWA", 0),
                                      (8, 2, "RWA", 0), (10, 6, "RWA", 0), (16, 5, "RWA", 0),
                                      (24, 5, "RWA", 0)]) for c in range(4)
]
QUEUE_RAS_REGS = [
    ("QERR", 0x2C, [(0, 1, "RO", 0), (1, 1, "W1C", 0), (2, 1, "RO", 0), (8, 8, "RO", 0)]),
    ("CPL_FAIL_IDX", 0x30, [(0, 16, "RO", 0), (16, 16, "RO", 0)]),
]


def reg_reset(fields):
    return sum(reset << lsb for lsb, _, _, reset in fields)
