"""Checks of the RAS reference model (hce_ras_model) against its specification.

The expected values come from the RAS unit document (doc/ras.rst) and the programming model's
"Errors, isolation and recovery" section, typed into each test, and from the shared package
(rtl/pkg/hce_pkg.sv) parsed here: the encodings, the error word's field layout and the
register table of the document are compared with the model. The SECDED check width comes from
the package's formula as the common cells document states it. Random cases use the seed in
HCE_SEED (default below) and print it. Run: .venv/bin/python -m pytest -q dv/model
"""

import re
from pathlib import Path

import pytest

from model import hce_queue_model as qm
from model import hce_ras_model as rm

ROOT = Path(__file__).resolve().parents[2]
SEED = 20261221               # default; HCE_SEED overrides it (dv/model/conftest.py)
WATCHDOG_SECONDS = 30
DC = qm.CFG_DATACENTER_ROT
SB = qm.CFG_SECURE_BOOT


pytestmark = pytest.mark.usefixtures("watchdog")


def pkg_text():
    return (ROOT / "rtl" / "pkg" / "hce_pkg.sv").read_text()


def pkg_enum(name):
    body = re.search(r"typedef enum logic \[[^\]]+\] \{([^{}]*)\}\s*" + name + ";",
                     pkg_text())
    assert body, f"{name} not found in hce_pkg.sv"
    return {k: int(v) if base == "d" else int(v, 16)
            for k, base, v in re.findall(r"(\w+)\s*=\s*\d+'([dh])([0-9a-fA-F]+)", body.group(1))}


def pkg_struct(name):
    """[(field, width)] of a packed struct of hce_pkg, in declaration order (MSB first)."""
    text = pkg_text()
    body = re.search(r"typedef struct packed \{([^{}]*)\}\s*" + name + ";", text).group(1)
    consts = {k: int(v) for k, v in re.findall(r"localparam int unsigned (\w+) = (\d+);", text)}
    widths = {"ras_src_e": 5, "ras_class_e": 3, "par_grp_e": 3, "par_inj_e": 2,
              "ras_err_word_t": 32}
    out = []
    for line in body.strip().splitlines():
        line = line.split("//")[0].strip().rstrip(";")
        if not line:
            continue
        m = re.match(r"logic \[(\w+)-1:0\]\s+(\w+)", line) or \
            re.match(r"logic \[(\d+):0\]\s+(\w+)", line)
        if m:
            hi = m.group(1)
            w = consts[hi] if hi in consts else int(hi) + 1
            out.append((m.group(2), w))
            continue
        m = re.match(r"logic\s+(\w+)", line)
        if m:
            out.append((m.group(1), 1))
            continue
        typ, fname = line.split()
        out.append((fname, widths[typ]))
    return out


# ------------------------------------------------------------------------------------------
# Encodings and layouts against the package and the documents
# ------------------------------------------------------------------------------------------
def test_status_codes_match_package():
    pkg = pkg_enum("status_e")
    names = [n for n in dir(rm) if n.startswith("ST_") and isinstance(getattr(rm, n), int)]
    assert len(names) >= 20
    for n in names:
        assert pkg[n] == getattr(rm, n), n
    # The programming model's status table lists every new code.
    prog = (ROOT / "doc" / "programming.rst").read_text()
    for n in ("ST_RD_TIMEOUT", "ST_WR_TIMEOUT", "ST_DESC_TIMEOUT", "ST_CPL_SLVERR",
              "ST_CPL_DECERR", "ST_CPL_TIMEOUT"):
        assert re.search(rf"0x{pkg[n]:02x}\s+{n}\s", prog), n


@pytest.mark.parametrize("enum,prefix", [("ras_src_e", "RAS_SRC_"), ("ras_class_e", "RAS_CLASS_"),
                                         ("par_grp_e", "PAR_GRP_"), ("par_inj_e", "PAR_INJ_")])
def test_ras_enums_match_package(enum, prefix):
    pkg = pkg_enum(enum)
    model = {n: getattr(rm, n) for n in dir(rm) if n.startswith(prefix)
             and isinstance(getattr(rm, n), int)}
    assert pkg == model


def test_error_word_layout_matches_package():
    fields = pkg_struct("ras_err_word_t")
    assert sum(w for _, w in fields) == 32
    lsb = {}
    pos = 32
    for name, width in fields:
        pos -= width
        lsb[name] = (pos, width)
    assert lsb == {"src": (27, 5), "cls": (24, 3), "rsvd22": (22, 2), "queue": (19, 3),
                   "job_valid": (18, 1), "core": (16, 2), "addr": (0, 16)}
    w = rm.ErrWord(src=0x1F, cls=7, core=3, queue=7, job_valid=True, addr=0xFFFF).pack()
    assert w == 0xFFFFFFFF & ~(3 << 22)
    rec = pkg_struct("ras_log_rec_t")
    assert rec == [("time_stamp", 32), ("seq", 16), ("sq_index", 16), ("err", 32)]
    ev = pkg_struct("ras_event_t")
    assert [f for f, _ in ev] == ["err", "sq_index", "scrub"]


def test_injection_command_layouts_match_package():
    assert [f for f, _ in pkg_struct("ras_inj_t")] == ["armed", "on_read", "double", "bit0",
                                                       "bit1"]
    assert [f for f, _ in pkg_struct("par_inj_t")] == ["armed", "group", "kind", "word0",
                                                       "word1", "bit_idx"]
    consts = dict(re.findall(r"localparam int unsigned (RAS_\w+|PAR_\w+) = (\d+);", pkg_text()))
    assert int(consts["RAS_LOG_DEPTH"]) == rm.RAS_LOG_DEPTH
    assert int(consts["RAS_NUM_RAMS"]) == len(rm.RAM_SOURCES)
    assert int(consts["RAS_NUM_SCRUB"]) == len(rm.HceRasModel.SCRUB_BIT)
    assert int(consts["PAR_WORD_W"]) == 5 and int(consts["PAR_BIT_W"]) == 6


def _doc_register_rows():
    """(offset, name, bits, access, reset) rows of doc/ras.rst's RAS register table."""
    text = (ROOT / "doc" / "ras.rst").read_text(encoding="utf-8")
    table = text.split("Planned registers of the RAS range")[1].split("Per queue (queue block")
    rows = []
    for part, queue in ((table[0], False), (table[1].split("Offsets 0x138")[0], True)):
        cur = None
        for line in part.splitlines():
            first = re.match(r"^(0x[0-9A-F+c]+)\s+(\S+)\s+(\d+(?::\d+)?)\s+(\S+)\s+"
                             r"(0x[0-9a-f]+|\d+)\s", line)
            more = re.match(r"^\.\.\s+(\d+(?::\d+)?)\s+(\S+)\s+(0x[0-9a-f]+|\d+)\s", line)
            if first:
                cur = (first.group(1), first.group(2))
                bits, acc, reset = first.group(3, 4, 5)
            elif more:
                bits, acc, reset = more.group(1, 2, 3)
            else:
                continue
            rows.append((cur[0], cur[1], bits, acc, int(reset, 0), queue))
    return rows


def test_register_table_matches_model():
    rows = _doc_register_rows()
    doc = {}
    for off, name, bits, acc, reset, queue in rows:
        hi, _, lo = bits.partition(":")
        lo = int(lo or hi)
        width = int(hi) - lo + 1
        doc.setdefault((off, name), []).append((lo, width, acc, reset))
    model = {}
    for name, offset, fields in rm.RAS_REGS:
        if name.startswith("INJ_PAR["):
            if name != "INJ_PAR[0]":
                continue
            key = ("0x1A0+4c", "INJ_PAR[c]")
        else:
            key = (f"0x{offset:03X}", name)
        model[key] = fields
    for name, offset, fields in rm.QUEUE_RAS_REGS:
        model[(f"0x{offset:02X}", name)] = fields
    # The INJ_* rows after INJ_PREFETCH say "as INJ_PREFETCH": the model repeats the fields.
    for key, fields in model.items():
        if key[1].startswith("INJ_") and key[1] not in ("INJ_PREFETCH", "INJ_PAR[c]"):
            assert fields == model[("0x180", "INJ_PREFETCH")], key
            continue
        if key[1].startswith("CNT_") and key[1] != "CNT_PREFETCH":
            assert fields == model[("0x140", "CNT_PREFETCH")], key
            continue
        got = doc.get(key)
        assert got is not None, f"{key} missing in doc/ras.rst"
        if key[1] == "CNT_PREFETCH":
            got = got + [(16, 16, "RO", 0)]          # the row says "bits 31:16 UNCORR"
        assert sorted(got) == sorted(fields), key
    assert {k for k in doc} <= set(model), set(doc) - set(model)


def test_codeword_widths_and_check_bits():
    # The common cells document: 7 check bits for 27 to 57 data bits, 8 for 58 to 120, 9 for
    # 121 to 247.
    for w, r in ((27, 7), (57, 7), (58, 8), (120, 8), (121, 9), (247, 9)):
        assert rm.secded_check_bits(w) == r
    expect = {DC: {"PREFETCH": 137, "RDBUF": 139, "WRBUF": 80, "CTX": 72, "KEY": 72,
                   "STACK": 72, "ERRLOG": 104},
              SB: {"PREFETCH": 72, "RDBUF": 74, "WRBUF": 80, "CTX": 72, "KEY": 72,
                   "STACK": 72, "ERRLOG": 104}}
    for cfg, widths in expect.items():
        got = {info.name: info.code_w for info in rm.ram_table(cfg).values()}
        assert got == widths, cfg.name
    text = (ROOT / "doc" / "ras.rst").read_text(encoding="utf-8")
    for name, w in expect[DC].items():
        assert re.search(rf"^  {name}\s.*\b{w}\b", text, re.M), name


def test_error_word_round_trip(rng):
    for _ in range(500):
        w = rm.ErrWord(rng.randrange(32), rng.randrange(8), rng.randrange(4), rng.randrange(8),
                       bool(rng.randrange(2)), rng.randrange(1 << 16))
        assert rm.ErrWord.unpack(w.pack()) == w
        rec = rm.LogRecord(w, rng.randrange(1 << 16), rng.randrange(1 << 16),
                           rng.randrange(1 << 32))
        assert rm.LogRecord.from_words(*rec.words()) == rec
    with pytest.raises(AssertionError):
        rm.ErrWord.unpack(1 << 22)


def test_status_of_each_source():
    E = rm.ErrWord
    assert rm.status_of(E(rm.RAS_SRC_PREFETCH, rm.RAS_CLASS_UNCORR)) == rm.ST_ECC_DESC
    assert rm.status_of(E(rm.RAS_SRC_RDBUF, rm.RAS_CLASS_UNCORR)) == rm.ST_ECC_RDBUF
    assert rm.status_of(E(rm.RAS_SRC_WRBUF, rm.RAS_CLASS_UNCORR)) == rm.ST_ECC_WRBUF
    assert rm.status_of(E(rm.RAS_SRC_CTX, rm.RAS_CLASS_UNCORR)) == rm.ST_ECC_CTX
    assert rm.status_of(E(rm.RAS_SRC_KEY, rm.RAS_CLASS_UNCORR)) == rm.ST_ECC_KEY
    assert rm.status_of(E(rm.RAS_SRC_STACK, rm.RAS_CLASS_UNCORR)) == rm.ST_ECC_STACK
    assert rm.status_of(E(rm.RAS_SRC_ERRLOG, rm.RAS_CLASS_UNCORR)) is None
    for src in rm.PARITY_SOURCES:
        assert rm.status_of(E(src, rm.RAS_CLASS_PARITY)) == rm.ST_STATE_PARITY
    assert rm.status_of(E(rm.RAS_SRC_AXI_RD, rm.RAS_CLASS_TIMEOUT)) == rm.ST_RD_TIMEOUT
    assert rm.status_of(E(rm.RAS_SRC_AXI_DESC, rm.RAS_CLASS_DECERR)) == rm.ST_DESC_DECERR
    assert rm.status_of(E(rm.RAS_SRC_AXI_WR, rm.RAS_CLASS_SLVERR)) == rm.ST_WR_SLVERR
    assert rm.status_of(E(rm.RAS_SRC_ERESET, rm.RAS_CLASS_RESET)) == rm.ST_ABORTED
    for src in rm.RAM_SOURCES:
        assert rm.status_of(E(src, rm.RAS_CLASS_CORR)) == rm.ST_OK


def test_status_precedence():
    # descriptor, read, engine, write
    assert rm.first_status([rm.ST_WR_SLVERR, rm.ST_STATE_PARITY]) == rm.ST_STATE_PARITY
    assert rm.first_status([rm.ST_ECC_CTX, rm.ST_RD_TIMEOUT]) == rm.ST_RD_TIMEOUT
    assert rm.first_status([rm.ST_ECC_WRBUF, rm.ST_WR_TIMEOUT]) == rm.ST_ECC_WRBUF
    assert rm.first_status([rm.ST_RD_SLVERR, rm.ST_DESC_TIMEOUT]) == rm.ST_DESC_TIMEOUT
    assert rm.first_status([rm.ST_OK, rm.ST_OK]) == rm.ST_OK


# ------------------------------------------------------------------------------------------
# Error log, counters, cause and interrupt
# ------------------------------------------------------------------------------------------
def _uncorr(src=rm.RAS_SRC_CTX, q=0, addr=0):
    return rm.ErrWord(src, rm.RAS_CLASS_UNCORR, 0, q, True, addr)


def test_log_fifo_order_pop_and_stamps():
    ras = rm.HceRasModel(DC)
    ras.advance(1000)
    for i in range(5):
        ras.event(_uncorr(addr=i), sq_index=i)
    assert ras.read_reg("ERRLOG_STATUS") & 0x3F == 5
    stamps = []
    for i in range(5):
        st = ras.read_reg("ERRLOG_STATUS")
        assert (st >> 8) & 1 == 1
        rec = rm.LogRecord.from_words(*(ras.read_reg(f"ERRLOG_HEAD{k}") for k in range(3)))
        assert rec.err.addr == i and rec.sq_index == i and rec.seq == i
        stamps.append(rec.time_stamp)
        ras.write_reg("ERRLOG_POP", 1)
    assert stamps == sorted(stamps) and stamps[0] >= 1000
    assert ras.read_reg("ERRLOG_STATUS") == 0
    assert all(ras.read_reg(f"ERRLOG_HEAD{k}") == 0 for k in range(3))
    ras.write_reg("ERRLOG_POP", 1)           # pop while empty: ignored
    assert ras.read_reg("ERRLOG_STATUS") == 0


def test_log_overflow_count_and_seq_gap():
    ras = rm.HceRasModel(SB)
    for i in range(rm.RAS_LOG_DEPTH + 7):
        ras.event(_uncorr(addr=i), sq_index=i)
    st = ras.read_reg("ERRLOG_STATUS")
    assert st & 0x3F == rm.RAS_LOG_DEPTH and (st >> 10) & 1 and st >> 16 == 7
    assert ras.cause & rm.CAUSE["LOG_OVF"]
    for _ in range(rm.RAS_LOG_DEPTH):
        ras.write_reg("ERRLOG_POP", 1)
    ras.event(_uncorr(addr=99))
    rec = rm.LogRecord.from_words(*(ras.read_reg(f"ERRLOG_HEAD{k}") for k in range(3)))
    assert rec.seq == rm.RAS_LOG_DEPTH + 7      # the dropped events left a gap in seq
    ras.write_reg("ERRLOG_STATUS", 1 << 10)
    assert ras.read_reg("ERRLOG_STATUS") >> 10 == 0
    ras.log.ovf_count = rm.RAS_CNT_MAX - 1
    ras.log._drop()
    ras.log._drop()
    assert ras.log.ovf_count == rm.RAS_CNT_MAX


def test_log_source_fifo_drop_counts_but_counters_see_all():
    ras = rm.HceRasModel(DC)
    for i in range(5):                       # five events of one source in one cycle
        assert ras.log.offer(rm.RasEvent(_uncorr(addr=i))) == (i < rm.SRC_FIFO_DEPTH)
        ras.counters.count(_uncorr(addr=i))
    assert ras.log.ovf_count == 3 and ras.counters.uncorr[rm.RAS_SRC_CTX] == 5
    ras.drain_log()
    assert ras.log.level == 2


def test_log_corr_rule_and_clear():
    ras = rm.HceRasModel(DC)
    corr = rm.ErrWord(rm.RAS_SRC_RDBUF, rm.RAS_CLASS_CORR, addr=3)
    ras.event(corr)
    assert ras.log.level == 0 and ras.counters.corr[rm.RAS_SRC_RDBUF] == 1
    ras.write_reg("RAS_CTRL", 1)
    ras.event(corr)
    assert ras.log.level == 1 and ras.cause == 0
    seq = ras.log.seq
    ras.write_reg("RAS_CTRL", 1 | 4)           # LOG_CLEAR
    assert ras.log.level == 0 and ras.log.seq == seq


def test_log_own_ecc(rng):
    for flips, uncorr in ((1, False), (2, True)):
        ras = rm.HceRasModel(DC)
        code_w = ras.rams_info[rm.RAS_SRC_ERRLOG].code_w
        b0, b1 = rng.sample(range(code_w), 2)
        ras.log.inj.write_reg(arm=True, double=flips == 2, bit0=b0, bit1=b1)
        ras.event(_uncorr(addr=5), sq_index=9)
        assert ras.log.inj.done and not ras.log.inj.armed
        st = ras.read_reg("ERRLOG_STATUS")
        assert bool((st >> 9) & 1) == uncorr
        cnt = ras.read_reg("CNT_ERRLOG")
        assert cnt == ((1 << 16) if uncorr else 1)
        assert bool(ras.cause & rm.CAUSE["LOG_ECC"]) == uncorr
        ras.read_reg("ERRLOG_HEAD0")             # reads of the head count only once
        assert ras.read_reg("CNT_ERRLOG") == cnt
        ras.write_reg("ERRLOG_POP", 1)
        assert ras.log.level == 0


def test_counters_saturate_clear_and_threshold():
    ras = rm.HceRasModel(DC)
    ras.write_reg("CORR_THRESH", 3)
    corr = rm.ErrWord(rm.RAS_SRC_KEY, rm.RAS_CLASS_CORR)
    for i in range(3):
        assert not ras.cause & rm.CAUSE["CORR_THRESH"]
        ras.event(corr)
    assert ras.cause & rm.CAUSE["CORR_THRESH"]
    ras.counters.corr[rm.RAS_SRC_KEY] = rm.RAS_CNT_MAX
    ras.event(corr)
    assert ras.read_reg("CNT_KEY") & 0xFFFF == rm.RAS_CNT_MAX
    ras.event(rm.ErrWord(rm.RAS_SRC_AXI_RD, rm.RAS_CLASS_SLVERR), 0)
    ras.event(rm.ErrWord(rm.RAS_SRC_AXI_WR, rm.RAS_CLASS_TIMEOUT), 0)
    ras.event(rm.ErrWord(rm.RAS_SRC_BANK, rm.RAS_CLASS_PARITY), 0)
    assert ras.read_reg("AXI_CNT") == (1 << 16) | 1 and ras.read_reg("PAR_CNT") == 1
    ras.write_reg("RAS_CTRL", 2)
    assert all(ras.read_reg("CNT_" + rm.SRC_NAMES[s]) == 0 for s in rm.RAM_SOURCES)
    assert ras.read_reg("AXI_CNT") == 0 and ras.read_reg("PAR_CNT") == 0


def test_cause_enable_and_w1c():
    ras = rm.HceRasModel(DC)
    assert ras.read_reg("RAS_CAUSE_EN") == 0x7FF
    ras.write_reg("RAS_CAUSE_EN", 0x7FF & ~rm.CAUSE["PARITY"])
    ras.event(rm.ErrWord(rm.RAS_SRC_BANK, rm.RAS_CLASS_PARITY), 0)
    assert ras.cause & rm.CAUSE["PARITY"] and not ras.irq_err
    ras.event(_uncorr())
    assert ras.irq_err
    ras.write_cause(rm.CAUSE["UNCORR"], set_bits=rm.CAUSE["UNCORR"])   # set wins
    assert ras.cause & rm.CAUSE["UNCORR"]
    ras.write_reg("RAS_CAUSE", rm.CAUSE_ALL)
    assert ras.cause == 0


# ------------------------------------------------------------------------------------------
# Injection and SECDED outcomes
# ------------------------------------------------------------------------------------------
@pytest.mark.parametrize("cfg", [DC, SB], ids=["dc", "sb"])
def test_ram_injection_one_shot(cfg, rng):
    ras = rm.HceRasModel(cfg)
    for src, ram in ras.rams.items():
        w = ram.info.code_w
        for on_read in (False, True):
            for double in (False, True):
                b0, b1 = rng.sample(range(w), 2)
                ram.inj.write_reg(arm=True, on_read=on_read, double=double, bit0=b0, bit1=b1)
                ram.inj.write_reg(bit0=w + 5)              # ignored while armed
                assert ram.inj.bit0 == b0
                ram.write(1, 0x55)
                assert ram.inj.armed == on_read
                _, cls = ram.read(1)
                assert cls == (rm.RAS_CLASS_UNCORR if double else rm.RAS_CLASS_CORR)
                assert ram.inj.done and not ram.inj.armed
                ram.inj.write_reg(clear_done=True)
                _, again = ram.read(1)
                # A write injection stays in the word; a read injection hit one read only.
                assert again == (rm.RAS_CLASS_NONE if on_read else cls)
                ram.write(1, 0x55)
                assert ram.read(1)[1] == rm.RAS_CLASS_NONE       # a rewrite clears it
        # Positions past the codeword flip nothing; equal positions flip one bit.
        ram.inj.write_reg(arm=True, on_read=False, double=True, bit0=w, bit1=w + 1)
        ram.write(2)
        assert ram.read(2)[1] == rm.RAS_CLASS_NONE and ram.inj.done
        ram.inj.write_reg(arm=True, double=True, bit0=3, bit1=3)
        ram.write(2)
        assert ram.read(2)[1] == rm.RAS_CLASS_CORR
        ram.inj.write_reg(arm=True)
        ram.inj.write_reg(arm=False)                              # disarm
        ram.write(3)
        assert ram.read(3)[1] == rm.RAS_CLASS_NONE and not ram.inj.armed


def test_job_read_of_injected_word_reports_and_hits():
    ras = rm.HceRasModel(DC)
    ras.rams[rm.RAS_SRC_STACK].inj.write_reg(arm=True, double=True, bit0=0, bit1=70)
    ras.ram_write(rm.RAS_SRC_STACK, 12)
    assert ras.ram_read(rm.RAS_SRC_STACK, 12, job=(3, 40), core=2) == rm.RAS_CLASS_UNCORR
    status, detail = ras.expected_error(3, 40)
    assert status == rm.ST_ECC_STACK
    assert rm.ErrWord.unpack(detail) == rm.ErrWord(rm.RAS_SRC_STACK, rm.RAS_CLASS_UNCORR, 2, 3,
                                                   True, 12)
    rec = rm.LogRecord.from_words(*(ras.read_reg(f"ERRLOG_HEAD{k}") for k in range(3)))
    assert rec.err.pack() == detail and rec.sq_index == 40
    assert ras.cause & rm.CAUSE["UNCORR"] and ras.read_reg("CNT_STACK") == 1 << 16


# ------------------------------------------------------------------------------------------
# Parity
# ------------------------------------------------------------------------------------------
def test_parity_detects_odd_flips_only():
    assert rm.parity_detects(1) and rm.parity_detects(3)
    assert not rm.parity_detects(2) and not rm.parity_detects(0)


def test_parity_injection_kinds_each_detected():
    for group, (words, half_parity, src) in rm.PARITY_GROUPS.items():
        for kind in (rm.PAR_INJ_CHECK, rm.PAR_INJ_DATA, rm.PAR_INJ_TWO):
            inj = rm.ParityInjector()
            w1 = 1 if words > 1 else 0
            inj.arm(group, kind, 0, bit=40, word1=w1)
            assert inj.take_write((group + 1) % 6, 0) == []           # another group
            faults = inj.take_write(group, 0)
            assert inj.done and not inj.armed
            expect_words = [0] + ([w1] if kind == rm.PAR_INJ_TWO and w1 != 0 else [])
            assert [w for w, _ in faults] == expect_words
            # Each fault is one flip in its own parity word: detected.
            assert all(rm.parity_detects(1) for _ in faults)
            assert all(h == (1 if half_parity else 0) for _, h in faults)
        bad = rm.ParityInjector()
        bad.arm(group, rm.PAR_INJ_DATA, words, bit=3)                 # word outside the group
        assert bad.take_write(group, words) == [] and not bad.done and bad.armed


def test_parity_lane_rules_and_detail():
    ras = rm.HceRasModel(DC)
    ended = ras.par_error(1, rm.PAR_GRP_BANK, 17, 0, None, dual=True,
                          lane_jobs={0: (0, 5), 1: (4, 9)})
    assert ended == [(0, 5), (4, 9)]                   # a bank lane holds both job lanes
    ended = ras.par_error(1, rm.PAR_GRP_CHAIN, 3, 1, None, dual=True,
                          lane_jobs={0: (0, 6), 1: (4, 10)})
    assert ended == [(4, 10)]                          # the upper half is lane 1's
    status, detail = ras.expected_error(4, 10)
    assert status == rm.ST_STATE_PARITY
    assert rm.ErrWord.unpack(detail) == rm.ErrWord(rm.RAS_SRC_CHAIN, rm.RAS_CLASS_PARITY, 1, 4,
                                                   True, 3 | 1 << 4)
    assert ras.expected_error(0, 6) is None
    assert ras.read_reg("PAR_CNT") == 3
    assert not rm.parity_word_used(rm.PAR_GRP_BANK, 24, keccak=False)
    assert rm.parity_word_used(rm.PAR_GRP_BANK, 24, keccak=True)
    assert not rm.parity_word_used(rm.PAR_GRP_PRECOMP, 0, keccak=True)


# ------------------------------------------------------------------------------------------
# Scrubbing
# ------------------------------------------------------------------------------------------
def test_scrub_fixes_single_leaves_double(rng):
    ras = rm.HceRasModel(DC)
    ctx = ras.rams[rm.RAS_SRC_CTX]
    for addr in range(0, 64 * 4):
        ctx.write(addr)
    ctx.inj.write_reg(arm=True, bit0=rng.randrange(72))
    ctx.write(70)                                      # an idle slot's word, single flip
    ctx.inj.write_reg(arm=True, double=True, bit0=1, bit1=2)
    ctx.write(130)
    reads, fixed, left = ras.scrub_pass_over(rm.RAS_SRC_CTX)
    assert reads == 256 and fixed == [70] and left == [130]
    assert ctx.stored_class(70) == rm.RAS_CLASS_NONE and ctx.stored_class(130) == \
        rm.RAS_CLASS_UNCORR
    assert ras.read_reg("SCRUB_STATUS") == (1 << 1) | (1 << 17)
    assert ras.cause & rm.CAUSE["SCRUB_UNCORR"] and not ras.cause & rm.CAUSE["UNCORR"]
    head = rm.LogRecord.from_words(*(ras.read_reg(f"ERRLOG_HEAD{k}") for k in range(3)))
    assert head.err.addr == 130 and not head.err.job_valid      # corrected ones not logged
    assert ras.read_reg("CNT_CTX") == (1 << 16) | 1
    # The next user of the uncorrectable word ends with its status.
    assert ras.ram_read(rm.RAS_SRC_CTX, 130, job=(2, 7)) == rm.RAS_CLASS_UNCORR
    assert ras.expected_error(2, 7)[0] == rm.ST_ECC_CTX
    # A second pass finds the fixed word clean: no new count.
    ras.scrub_pass_over(rm.RAS_SRC_CTX, eligible=lambda a: a != 130)
    assert ras.read_reg("CNT_CTX") & 0xFFFF == 1


def test_scrub_writeback_cancelled_and_disabled():
    ras = rm.HceRasModel(DC)
    pf = ras.rams[rm.RAS_SRC_PREFETCH]
    pf.inj.write_reg(arm=True, bit0=9)
    pf.write(5)
    _, fixed, _ = ras.scrub_pass_over(rm.RAS_SRC_PREFETCH, changed=lambda a: a == 5)
    assert fixed == [] and pf.stored_class(5) == rm.RAS_CLASS_CORR
    ras.write_reg("SCRUB_CTRL", 0xE | 0x1000 << 16)               # PREFETCH off
    assert ras.scrub_pass_over(rm.RAS_SRC_PREFETCH) == (0, [], [])
    ras.write_reg("SCRUB_CTRL", 0xF)                               # interval 0: off
    assert ras.scrub_pass_over(rm.RAS_SRC_PREFETCH) == (0, [], [])


def test_scrub_rate_and_pass_bound():
    assert rm.scrub_interval_of(0) == 0
    assert rm.scrub_interval_of(1) == 16 and rm.scrub_interval_of(15) == 16
    assert rm.scrub_interval_of(4096) == 4096
    ctx_words = rm.ram_table(DC)[rm.RAS_SRC_CTX].depth
    assert rm.scrub_pass_cycles_max(ctx_words, 0x1000) == 16_777_216   # doc: 16.8 million
    pf = rm.ram_table(DC)[rm.RAS_SRC_PREFETCH]
    assert rm.scrub_pass_cycles_max(pf.depth * pf.instances, 0x1000) == 524_288
    assert rm.scrub_job_delay_max(2) == 2


@pytest.mark.parametrize("interval", [16, 17, 64, 4096])
def test_scrub_delay_bound_under_random_traffic(interval, rng):
    """Job transfers on a one-port RAM (context store shape: 3 to 54 words) never wait more
    than SCRUB_DELAY_MAX cycles for the scrubber, and the scrubber takes at most 2 port
    cycles per interval."""
    horizon = 20_000
    reqs = []
    t = 0
    while t < horizon - 100:
        t += rng.choice([0, 1, 2, 5, 20, 60])
        reqs.append((t, rng.randint(3, 54)))
    port = rm.ScrubPortModel(interval, writeback_rate=0.5, rng=rng)
    waits = port.run(reqs, horizon)
    assert len(waits) > 100
    assert max(waits) <= rm.SCRUB_DELAY_MAX
    assert port.scrub_cycles <= 2 * (horizon // rm.scrub_interval_of(interval) + 1)
    idle = rm.ScrubPortModel(0).run(reqs, horizon)
    assert max(idle) == 0


# ------------------------------------------------------------------------------------------
# Time-outs and quarantine
# ------------------------------------------------------------------------------------------
def test_timeout_window_and_reset_values():
    ras = rm.HceRasModel(DC)
    assert ras.read_reg("TIMEOUT_CTRL") == 0xFF | 0xFF << 8 | 0xC << 16
    t = ras.timeouts
    assert t.window(False) == (254 * 4096, 255 * 4096)      # about 2.1 ms at 500 MHz
    assert t.window(True) == (255 * 4096, 256 * 4096)       # from the later of AW and WLAST
    ras.write_reg("TIMEOUT_CTRL", 10 | 0 << 8 | 4 << 16)
    assert t.window(False) == (144, 160) and t.window(True) is None
    assert t.times_out(143, False) == "no" and t.times_out(150, False) == "maybe"
    assert t.times_out(160, False) == "yes" and t.times_out(10 ** 6, True) == "no"


@pytest.mark.parametrize("cfg,rd_max,wr_max", [(DC, 7, 7), (SB, 1, 1)], ids=["dc", "sb"])
def test_quarantine_limits(cfg, rd_max, wr_max):
    ras = rm.HceRasModel(cfg)
    assert ras.timeouts.rd_quar_max == rd_max and ras.timeouts.wr_quar_max == wr_max
    for i in range(rd_max):
        ras.axi_error(rm.RAS_SRC_AXI_RD, rm.RAS_CLASS_TIMEOUT, (0, i), axi_id=i)
    assert not ras.timeouts.stuck and ras.read_reg("TIMEOUT_STATUS") == rd_max
    assert ras.expected_error(0, 0)[0] == rm.ST_RD_TIMEOUT
    ras.timeouts.late_response(False)
    ras.axi_error(rm.RAS_SRC_AXI_RD, rm.RAS_CLASS_TIMEOUT, (0, 20))
    assert not ras.timeouts.stuck
    ras.axi_error(rm.RAS_SRC_AXI_DESC, rm.RAS_CLASS_TIMEOUT, (1, 0))
    assert ras.timeouts.stuck and ras.cause & rm.CAUSE["AXI_STUCK"]
    assert ras.expected_error(1, 0)[0] == rm.ST_DESC_TIMEOUT and (1, 0) in ras.desc_lost
    assert ras.read_reg("AXI_CNT") >> 16 == rd_max + 2


def test_bus_error_detail_and_log_address():
    """A bus error names its job in the detail and the log record; the log record has the
    failing burst's AXI ID, and so has the detail of a data read, while a descriptor fetch's
    detail has address 0 (RAS unit microarchitecture, "Job identity")."""
    ras = rm.HceRasModel(DC)
    rd = ras.axi_error(rm.RAS_SRC_AXI_RD, rm.RAS_CLASS_SLVERR, (2, 7), axi_id=5)
    desc = ras.axi_error(rm.RAS_SRC_AXI_DESC, rm.RAS_CLASS_DECERR, (3, 9), axi_id=6)
    assert ras.expected_detail(2, 7, rm.ST_RD_SLVERR) == \
        rm.ErrWord(rm.RAS_SRC_AXI_RD, rm.RAS_CLASS_SLVERR, 0, 2, True, 5).pack()
    assert ras.expected_detail(3, 9, rm.ST_DESC_DECERR) == \
        rm.ErrWord(rm.RAS_SRC_AXI_DESC, rm.RAS_CLASS_DECERR, 0, 3, True, 0).pack()
    ras.drain_log()
    logged = [(r.err, r.sq_index) for r, _ in ras.log.records]
    assert sorted(logged, key=lambda e: e[1]) == [(rd, 7), (desc, 9)]
    assert desc.addr == 6 and desc.job_valid and desc.queue == 3


# ------------------------------------------------------------------------------------------
# Queue isolation, halt, refused writes, failed records
# ------------------------------------------------------------------------------------------
def test_reservation_stops_only_the_full_queue(rng):
    """Random traffic on every queue; queue 0's ring is never drained. With slots reserved at
    hand-over every other queue finishes; the single-stream rule would have blocked them."""
    cfg = DC
    queues = [rm.QueueRas(cq_log2=2, enabled=True) for _ in range(cfg.num_queues)]
    todo = [rng.randint(20, 40) for _ in queues]
    next_idx = [0] * len(queues)
    in_flight = []                          # (finish cycle, queue, sq_index)
    for cycle in range(4000):
        for q, st in enumerate(queues):
            if todo[q] and st.may_hand_on(cycle):
                st.hand_on(next_idx[q], cycle)
                in_flight.append((cycle + rng.randint(5, 80), q, next_idx[q]))
                next_idx[q] += 1
                todo[q] -= 1
        done = sorted(j for j in in_flight if j[0] <= cycle)
        for q, st in enumerate(queues):
            if q == 0:
                continue
            if st.used and rng.random() < 0.5:
                st.consume()
        for job in done:
            in_flight.remove(job)
            queues[job[1]].complete(job[2], rm.ST_OK)     # always a slot: never waits
    assert all(t == 0 for t in todo[1:]) and not in_flight
    assert todo[0] > 0 and queues[0].cq_noroom()
    assert queues[0].used == queues[0].cq_size - 1


def test_single_stream_rule_blocks_other_queues(rng):
    """The rule this specification replaces: queues hand on without a slot and records leave
    in one stream that waits for the head record's ring. Queue 0's undrained ring then holds
    up every other queue's records (so the isolation test above tests something)."""
    queues = [rm.QueueRas(cq_log2=2, enabled=True) for _ in range(4)]
    stream = []                              # queue of each completed job, completion order
    for n in range(40):
        stream.append(n % 4)
    written = [0] * 4
    blocked = False
    while stream:
        if rm.single_stream_blocks(queues, stream):
            blocked = True
            break
        q = stream.pop(0)
        queues[q].cq_tail += 1
        written[q] += 1
        for other in range(1, 4):
            if queues[other].used:
                queues[other].consume()
    assert blocked and written[0] == queues[0].cq_size - 1
    assert any(q != 0 for q in stream)


def test_reset_size_ring_stops_its_queue_alone():
    st = rm.QueueRas(enabled=True)                   # CQ_LOG2 = 0 at reset: one entry
    assert st.cq_size == 1 and st.cq_noroom() and not st.may_hand_on()


def test_job_window_limit():
    st = rm.QueueRas(cq_log2=8, enabled=True)
    for i in range(rm.JOB_WINDOW):
        st.hand_on(i)
    assert not st.may_hand_on()


@pytest.mark.parametrize("cfg,bound", [(DC, 14), (SB, 8)], ids=["dc", "sb"])
def test_halt_latency_and_bound(cfg, bound):
    assert rm.halt_after_max(cfg) == bound
    st = rm.QueueRas(cq_log2=6, enabled=True, halt_on_err=True)
    st.hand_on(0, cycle=0)
    st.error_strobe(cycle=100)
    assert st.halted and st.may_hand_on(101)          # the cycle after the strobe
    assert not st.may_hand_on(102)                    # the second cycle after: never
    with pytest.raises(RuntimeError):
        st.hand_on(1, cycle=102)
    st.restart()
    assert st.may_hand_on(103)
    cont = rm.QueueRas(cq_log2=6, enabled=True, halt_on_err=False)
    cont.error_strobe(cycle=5)
    assert not cont.halted and cont.may_hand_on(7)


def test_refused_configuration_writes():
    st = rm.QueueRas(cq_log2=3, enabled=True)
    for reg in ("SIZE", "SQ_BASE_LO", "SQ_BASE_HI", "CQ_BASE_LO", "CQ_BASE_HI"):
        assert st.csr_write(reg, 0x505) == "SLVERR"
    assert st.cq_log2 == 3 and st.cfg_refused
    assert st.csr_write("SQ_TAIL", 4) == "OKAY"
    st.enabled = False
    st.hand_on = None                                  # not used below
    st.reserved.add(7)                                 # busy: still refused
    assert st.csr_write("SIZE", 0x500) == "SLVERR"
    st.reserved.clear()
    st.cq_tail = 5
    assert st.csr_write("SIZE", 0x505) == "OKAY"
    assert st.cq_log2 == 5 and st.cq_tail == 0         # the ring restarts


def test_failed_completion_record_state():
    ras = rm.HceRasModel(DC)
    q = 2
    st = ras.queues[q]
    st.cq_log2, st.enabled, st.halt_on_err = 2, True, False
    phases = []

    def run(indices, fail):
        for i in indices:
            ras.ledger.submitted(q, i)
            st.hand_on(i)
        for i in indices:
            if i in fail:
                phases.append(("fail", ras.cpl_write_failed(q, i, fail[i], cycle=10)))
            else:
                phases.append(st.complete(i, rm.ST_OK))
                ras.ledger.record(q, i)

    run([0, 1, 2], {1: rm.ST_CPL_DECERR})
    # The queue halts whatever HALT_ON_ERR says; the jobs already handed on completed.
    assert st.halted and st.cpl_fail and st.cpl_fail_cnt == 1 and st.cpl_fail_idx == (1, 1)
    assert st.last_err == rm.ST_CPL_DECERR and not st.may_hand_on(100)
    assert ras.cause & rm.CAUSE["CPL_FAIL"] and ras.cause & rm.CAUSE["AXI"]
    rec = rm.LogRecord.from_words(*(ras.read_reg(f"ERRLOG_HEAD{k}") for k in range(3)))
    assert rec.err == rm.ErrWord(rm.RAS_SRC_AXI_CPL, rm.RAS_CLASS_DECERR, 0, q, True, 1)
    assert rec.sq_index == 1
    st.consume(3)                              # software passes the failed slot too
    st.restart()
    assert not st.halted and st.cpl_fail_idx is None and st.cpl_fail_cnt == 0
    run([3, 4, 5], {4: rm.ST_CPL_TIMEOUT})
    # Slots 0, 1 (failed), 2, 3, then 0 (failed) and 1 of the second pass with phase 0: a
    # failed record moves CQ_TAIL like a good one.
    assert phases == [(0, 1), ("fail", 1), (2, 1), (3, 1), ("fail", 0), (1, 0)]
    assert st.cpl_fail_idx == (0, 4) and st.last_err == rm.ST_CPL_TIMEOUT
    assert ras.cause & rm.CAUSE["TIMEOUT"] and ras.timeouts.wr_quar == 1
    assert ras.ledger.jobs_lost() == 0 and not ras.ledger.duplicates


# ------------------------------------------------------------------------------------------
# The ledger: one record per descriptor
# ------------------------------------------------------------------------------------------
def test_ledger_duplicates_and_lost():
    led = rm.JobLedger()
    for i in range(4):
        led.submitted(0, i)
    led.record(0, 0)
    led.record(0, 1)
    assert led.record(0, 1) is None and led.duplicates == [(0, 1, "record")]
    led.record_failure(0, 2)
    assert led.jobs_lost() == 1                        # sq_index 3 has nothing
    with pytest.raises(RuntimeError):
        led.submitted(0, 3)
    led.record(0, 3)
    led.submitted(0, 3)                                # the ring wrapped: a new pass
    led.record(0, 3)
    assert led.jobs_lost() == 0 and led.descriptors() == 5


def test_ledger_bus_reset_and_resubmission(rng):
    led = rm.JobLedger()
    for i in range(10):
        led.submitted(1, i)
    for i in range(4):
        led.record(1, i)
    dropped = led.bus_reset()
    assert sorted(k[1] for k in dropped) == list(range(4, 10))
    for new_idx, ((q, old_idx), number) in enumerate(sorted(dropped.items())):
        led.resubmitted(number, 1, new_idx)
    assert led.jobs_lost() == 6
    for new_idx in range(6):
        led.record(1, new_idx)
    assert led.jobs_lost() == 0 and led.descriptors() == 10 and not led.duplicates


def test_engine_reset_ends_jobs_in_flight():
    ras = rm.HceRasModel(DC)
    ras.engine_reset([(0, 3, 1), (5, 8, 2)])
    for (q, idx, core) in ((0, 3, 1), (5, 8, 2)):
        status, detail = ras.expected_error(q, idx)
        assert status == rm.ST_ABORTED
        assert rm.ErrWord.unpack(detail) == rm.ErrWord(rm.RAS_SRC_ERESET, rm.RAS_CLASS_RESET,
                                                       core, q, True, core)
    assert ras.cause & rm.CAUSE["ERESET"] and ras.log.level == 2


# ------------------------------------------------------------------------------------------
# Side by side with the queue model
# ------------------------------------------------------------------------------------------
class _Mem:
    def __init__(self, data):
        self.data = data

    def read(self, addr, length):
        return self.data[addr:addr + length]


def test_with_queue_model(rng):
    """Descriptors predicted by the queue model, hits registered with the RAS model: the
    adjusted expectations, the records as the specification writes them, and the ledger."""
    mem = _Mem(bytes(rng.randrange(256) for _ in range(1 << 16)))
    qmod = qm.HceQueueModel(DC, mem)
    ras = rm.HceRasModel(DC)
    for q in range(DC.num_queues):
        qmod.configure_queue(q, 0x10000 + 0x1000 * q, 4, 0x20000 + 0x100 * q, 4,
                             halt_on_err=bool(q & 1))
    expectations = []
    for n in range(64):
        q = n % DC.num_queues
        desc = qm.HceDescriptor(opcode=qm.OP_HASH, mode=rng.choice(qm.HASH_MODES[:6]),
                                tag=rng.randrange(1 << 16), src_addr=rng.randrange(1 << 15),
                                src_len=rng.randrange(300), dst_addr=0x8000)
        exp = qmod.submit(q, desc)
        ras.ledger.submitted(q, exp.sq_index)
        expectations.append(exp)
    # (Hits are registered before the queue model's expectation is passed through them, as
    # predict() is to do once it calls the RAS model.)
    # Hits: a read-buffer error on one job, a prefetch error on another, a parity error and
    # a write error with a read error on a third (the read error wins).
    hit_rd, hit_pf, hit_mix = expectations[3], expectations[10], expectations[17]
    ras.hit(hit_rd.queue, hit_rd.sq_index, rm.ErrWord(rm.RAS_SRC_RDBUF, rm.RAS_CLASS_UNCORR, 0,
                                                      hit_rd.queue, True, 0x31))
    ras.hit(hit_pf.queue, hit_pf.sq_index, rm.ErrWord(rm.RAS_SRC_PREFETCH, rm.RAS_CLASS_UNCORR,
                                                      0, hit_pf.queue, True, 0x2005))
    ras.hit(hit_mix.queue, hit_mix.sq_index, rm.ErrWord(rm.RAS_SRC_AXI_WR, rm.RAS_CLASS_SLVERR,
                                                        0, hit_mix.queue, True, 0x21))
    ras.hit(hit_mix.queue, hit_mix.sq_index, rm.ErrWord(rm.RAS_SRC_AXI_RD, rm.RAS_CLASS_DECERR,
                                                        0, hit_mix.queue, True, 4))
    errors = []
    for exp in expectations:
        adj = ras.apply_hits(exp.queue, exp.sq_index, exp)
        qmod.queues[exp.queue].outstanding[exp.sq_index] = adj
        detail = ras.expected_detail(exp.queue, exp.sq_index, adj.status)
        rec = qm.HceCompletion(tag=adj.tag or 0, opcode=adj.opcode or 0, status=adj.status,
                               phase=1, queue=exp.queue, sq_index=exp.sq_index,
                               out_bytes=adj.out_bytes or 0, detail=detail)
        got, errs = qmod.observe(exp.queue, rec)
        errors += errs + ras.on_record(exp.queue, rec, got)
    assert not errors, errors
    assert ras.apply_hits(hit_rd.queue, hit_rd.sq_index, hit_rd).status == rm.ST_ECC_RDBUF
    pf = ras.apply_hits(hit_pf.queue, hit_pf.sq_index, hit_pf)
    assert pf.status == rm.ST_ECC_DESC and pf.tag == 0 and pf.opcode == 0 and pf.irq
    assert ras.apply_hits(hit_mix.queue, hit_mix.sq_index, hit_mix).status == rm.ST_RD_DECERR
    assert ras.ledger.jobs_lost() == 0 and qmod.all_done()
    # A record with a wrong detail, and a second record, are flagged.
    bad = qm.HceCompletion(status=rm.ST_OK, queue=0, sq_index=0, detail=1)
    errs = ras.on_record(0, bad, None)
    assert any("detail" in e for e in errs) and any("second record" in e for e in errs)
    lines = rm.perf_lines(46, ras.ledger.descriptors(), ras.ledger.descriptors()
                          - ras.ledger.jobs_lost(), DC)
    assert lines == ["PERF ras_injections_run 46 cases limit 26",
                     "PERF ras_jobs_lost 0 descriptors limit 0"]


# ------------------------------------------------------------------------------------------
# The injection plan and its acceptance
# ------------------------------------------------------------------------------------------
@pytest.mark.parametrize("cfg", [DC, SB], ids=["dc", "sb"])
def test_injection_plan_covers_every_target(cfg):
    plan = rm.injection_plan(cfg)
    assert len(plan) == 46 and len({c.name() for c in plan}) == 46
    assert rm.required_injection_cases(cfg) == 26
    for src in rm.RAM_SOURCES + rm.PARITY_SOURCES:
        assert sum(c.src == src for c in plan) >= 2, rm.SRC_NAMES[src]
    cores = {c.core for c in plan if c.is_parity}
    assert cores == set(range(cfg.num_cores))


@pytest.mark.parametrize("halt", [False, True], ids=["continue", "halt"])
def test_injection_expectations(halt):
    for case in rm.injection_plan(DC):
        exp = rm.expect(case, DC, halt)
        if case.is_parity:
            assert exp.status == rm.ST_STATE_PARITY and exp.failed_jobs == 1
            assert exp.halts == halt and exp.log_records == 1
        elif case.flips == 1:
            assert exp.failed_jobs == 0 and exp.status == rm.ST_OK and exp.corr_min >= 1
            assert not exp.halts and exp.cause == 0
        elif case.src == rm.RAS_SRC_ERRLOG:
            assert exp.failed_jobs == 0 and exp.cause == rm.CAUSE["LOG_ECC"]
        else:
            assert exp.failed_jobs == 1 and exp.status == rm.SRC_UNCORR_STATUS[case.src]
            assert exp.halts == halt and exp.cause == rm.CAUSE["UNCORR"]
    pf = rm.expect(rm.InjectionCase(rm.RAS_SRC_PREFETCH, 2), DC, False)
    assert pf.uncorr == 1                              # the banks report once per read
    dual = rm.expect(rm.InjectionCase(rm.RAS_SRC_BANK, par_kind=rm.PAR_INJ_DATA), DC, True,
                     dual=True)
    assert dual.failed_jobs == 2 and dual.uncorr == 2


def test_injection_case_end_to_end_with_model(rng):
    """Each RAM case of the plan played on the model: a job writes and reads the word, other
    jobs read clean words; the outcome matches expect() and no descriptor is lost."""
    for case in rm.injection_plan(DC):
        if case.is_parity:
            continue
        ras = rm.HceRasModel(DC)
        queue = ras.queues[0]
        queue.cq_log2, queue.enabled, queue.halt_on_err = 4, True, True
        for i in range(4):
            ras.ledger.submitted(0, i)
            queue.hand_on(i)
        if case.src == rm.RAS_SRC_ERRLOG:
            ras.log.inj.write_reg(arm=True, on_read=case.on_read, double=case.flips == 2,
                                  bit0=5, bit1=77)
            ras.event(_uncorr(rm.RAS_SRC_CTX, addr=1))
            st = ras.read_reg("ERRLOG_STATUS")
            assert bool((st >> 9) & 1) == (case.flips == 2)
            failed = []
        else:
            ram = ras.rams[case.src]
            ram.inj.write_reg(arm=True, on_read=case.on_read, double=case.flips == 2,
                              bit0=rng.randrange(ram.info.code_w), bit1=ram.info.code_w - 1)
            failed = []
            for i in range(4):
                if case.src == rm.RAS_SRC_PREFETCH:
                    ras.prefetch_land(0, i)
                    cls = ras.prefetch_read(0, i, job=(0, i))
                else:
                    ram.write(i * 16)
                    cls = ras.ram_read(case.src, i * 16, job=(0, i))
                if cls == rm.RAS_CLASS_UNCORR:
                    failed.append(i)
        exp = rm.expect(case, DC, True)
        assert len(failed) == exp.failed_jobs, case.name()
        for i in range(4):
            got = ras.expected_error(0, i)
            status = got[0] if got else rm.ST_OK
            assert status == (exp.status if i in failed else rm.ST_OK), case.name()
            if status != rm.ST_OK:
                queue.error_strobe(cycle=i)
            queue.complete(i, status)
            ras.ledger.record(0, i)
        if case.src != rm.RAS_SRC_ERRLOG:
            c = ras.counters
            assert c.corr[case.src] >= exp.corr_min and c.uncorr[case.src] == exp.uncorr
        assert queue.halted == exp.halts and ras.ledger.jobs_lost() == 0
        assert bool(ras.cause & exp.cause) or exp.cause == 0
