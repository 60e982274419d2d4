"""Context store bench: port packing, the engines' agents and the slot model.

The slot model follows the context store microarchitecture (sections "Slot format",
"Transfers", "Context affinity", "Reliability and scrubbing", "Reset"): what each commit, clear
and ECC event leaves in a slot and what each restore must return. Nothing is read from the
design but its ports, and the RAM write strobe that the double-error test aims its injection at.

One cycle loop drives every input at the falling edge and reads every output in the read-only
phase after it; the agents see the handshakes of the cycle and choose the next cycle's inputs.
"""

import os
import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, ReadOnly, RisingEdge, Timer

from model import hce_ctx_model as cm
from model import hce_hash_model as hm

# Encodings of hce_pkg.
OP_RESTORE, OP_COMMIT, OP_CLEAR, OP_PREFIX, OP_RELEASE = 0, 1, 2, 3, 4
OPC_INIT, OPC_UPDATE, OPC_FINAL, OPC_SQUEEZE = 0x05, 0x06, 0x07, 0x08
ST_OK, ST_ECC_CTX, ST_CTX_INVALID, ST_KEY_CHANGED = 0x00, 0x12, 0x38, 0x23
SHA256_FAMILY = (hm.MODE_SHA224, hm.MODE_SHA256)

# Packed structs, fields from the most significant down, as hce_pkg declares them.
REQ_FIELDS = [("op", 3), ("slot", 6), ("opcode", 8), ("mode", 8), ("msg_len", 32),
              ("state_kept", 1), ("state_wr", 1), ("hdr", 64), ("byte_cnt", 128)]
RSP_FIELDS = [("status", 8), ("hdr", 64), ("byte_cnt", 128), ("state_skip", 1)]
WORD_FIELDS = [("idx", 5), ("data", 64), ("last", 1)]
BEAT_FIELDS = [("data", 64), ("keep", 4), ("last", 1), ("poison", 1), ("lane", 1)]
ERR_FIELDS = [("corr", 1), ("uncorr", 1), ("scrub", 1), ("addr", 12)]


def width(fields):
    return sum(w for _, w in fields)


def pack(fields, **values):
    word = 0
    for name, w in fields:
        v = values.get(name, 0)
        assert 0 <= v < (1 << w), (name, v)
        word = (word << w) | v
    return word


def unpack(fields, word):
    out = {}
    for name, w in reversed(fields):
        out[name] = word & ((1 << w) - 1)
        word >>= w
    return out


def state_words(mode):
    return 8 if hm.is_sha2(mode) else 25


def part_words(part_bytes):
    return (part_bytes + 7) // 8


def seed_of():
    return int(os.environ.get("HCE_SEED", "1"), 0)


class SlotModel:
    """Valid flags and words of every slot; None is a word never written since reset."""

    def __init__(self, num_ctx):
        self.num_ctx = num_ctx
        self.valid = [False] * num_ctx
        self.words = [[None] * 64 for _ in range(num_ctx)]
        self.bad = set()  # (slot, word) holding an uncorrectable codeword

    def clear(self, slot):
        self.valid[slot] = False
        for w in range(cm.CTX_USED_WORDS):
            self.words[slot][w] = 0
            self.bad.discard((slot, w))

    def write(self, slot, word, data, double=False):
        self.words[slot][word] = data
        if double:
            self.bad.add((slot, word))
        else:
            self.bad.discard((slot, word))


class Agent:
    """One engine's requests: a queue of parts, each a list of transfers with expectations."""

    def __init__(self, bench, e):
        self.bench = bench
        self.e = e
        self.ops = []          # pending transfers: dicts
        self.cur = None
        self.resident = None   # slot the engine's resident register should hold
        self.log = []

    def busy(self):
        return self.cur is not None or bool(self.ops)

    def push(self, op):
        self.ops.append(op)


class CtxBench:
    """Drives hce_ctx_tb: agents, a state-file loader, tail words, key counts, the model."""

    def __init__(self, dut, num_eng, num_ctx, rng):
        self.dut = dut
        self.n = num_eng
        self.num_ctx = num_ctx
        self.rng = rng
        self.model = SlotModel(num_ctx)
        self.agents = [Agent(self, e) for e in range(num_eng)]
        self.key_gen = [0] * 16
        self.errors = []
        self.cycle = 0
        self.ready_prob = 1.0
        self.rd_ok_prob = 1.0
        self.inj_double_words = set()  # RAM addresses to write with a double error
        self.ras_reports = []
        self.stats = {"restore": 0, "commit": 0, "clear": 0, "skip": 0, "release": 0,
                      "invalid": 0, "key_changed": 0, "ecc": 0, "prefix": 0}
        # Input shadows.
        self.req_valid = 0
        self.req = [0] * num_eng
        self.gen_write = []   # (slot, gen) waiting to be written

    # ---------------------------------------------------------------------------------------
    # Ports
    # ---------------------------------------------------------------------------------------
    def _vec(self, items, w):
        word = 0
        for i, v in enumerate(items):
            word |= v << (w * i)
        return word

    def _slice(self, sig, i, w):
        return (int(sig.value) >> (w * i)) & ((1 << w) - 1)

    async def start(self):
        dut = self.dut
        if not getattr(self, "clock_started", False):
            cocotb.start_soon(Clock(dut.clk_i, 2500, unit="ps").start())
            self.clock_started = True
        for sig in (dut.eng_ctx_req_valid_i, dut.eng_ctx_req_i, dut.ctx_eng_rsp_ready_i,
                    dut.ctx_core_ready_i, dut.ctx_pad_part_ready_i, dut.pad_ctx_tail_valid_i,
                    dut.pad_ctx_tail_i, dut.eng_ctx_abort_i, dut.tb_rd_ok_i, dut.tb_state_we_i,
                    dut.tb_state_eng_i, dut.tb_state_idx_i, dut.tb_state_data_i,
                    dut.tb_gen_we_i, dut.tb_gen_slot_i, dut.tb_gen_i,
                    dut.ras_ctx_scrub_valid_i, dut.ras_ctx_scrub_i, dut.ras_ctx_inj_single_i,
                    dut.ras_ctx_inj_double_i):
            sig.value = 0
        dut.rst_ni.value = 0
        for _ in range(4):
            await RisingEdge(dut.clk_i)
        await FallingEdge(dut.clk_i)
        dut.rst_ni.value = 1
        self.model = SlotModel(self.num_ctx)
        for a in self.agents:
            a.resident = None

    async def wait_zero_fill(self, limit):
        for _ in range(limit):
            await RisingEdge(self.dut.clk_i)
            if int(self.dut.ctx_zero_done_o.value):
                return
        raise AssertionError("zero fill did not finish")

    # ---------------------------------------------------------------------------------------
    # Model side of each transfer
    # ---------------------------------------------------------------------------------------
    def expect_restore(self, a, op):
        """Expected response, state words and partial words of a restore or prefix read."""
        m = self.model
        s = op["slot"]
        exp = {"status": ST_OK, "words": [], "parts": [], "skip": 0, "clear": False,
               "ecc_word": None}
        if not m.valid[s]:
            exp["status"] = ST_CTX_INVALID
            return exp
        if (s, 0) in m.bad:
            exp["status"] = ST_ECC_CTX
            exp["clear"] = True
            return exp
        hdr = cm.unpack_header(m.words[s][0])
        if op["op"] == OP_PREFIX:
            ok = (hdr["state"] == cm.CTX_ST_ABSORB and not hdr["keyed"] and not hdr["at_iv"]
                  and hdr["part_bytes"] == 0)
        elif op["opcode"] == OPC_SQUEEZE:
            ok = hdr["state"] == cm.CTX_ST_SQUEEZE
        else:
            ok = hdr["state"] == cm.CTX_ST_ABSORB
        ok = ok and hdr["mode"] == op["mode"]
        if not ok:
            exp["status"] = ST_CTX_INVALID
            return exp
        if hdr["keyed"] and hdr["key_gen"] != self.key_gen[hdr["key_slot"]]:
            exp["status"] = ST_KEY_CHANGED
            exp["clear"] = True
            return exp
        exp["hdr"] = m.words[s][0]
        if (s, 1) in m.bad or (s, 2) in m.bad:
            exp["status"] = ST_ECC_CTX
            exp["clear"] = True
            return exp
        exp["cnt"] = m.words[s][1] | (m.words[s][2] << 64)
        blk = hm.block_bytes(hdr["mode"])
        skip = op["op"] == OP_RESTORE and (
            hdr["at_iv"] or (a.resident == s and op["state_kept"])
            or (op["opcode"] == OPC_UPDATE and op["msg_len"] < blk - hdr["part_bytes"]))
        exp["skip"] = int(bool(skip))
        n_state = 0 if skip else state_words(hdr["mode"])
        n_part = 0 if op["op"] == OP_PREFIX else part_words(hdr["part_bytes"])
        for i in range(n_state):
            exp["words"].append((i, m.words[s][3 + i], int(i == n_state - 1),
                                 (s, 3 + i) in m.bad))
        for j in range(n_part):
            last = j == n_part - 1
            keep = 8
            if last and hdr["part_bytes"] % 8:
                keep = hdr["part_bytes"] % 8
            exp["parts"].append((m.words[s][28 + j], keep, int(last), (s, 28 + j) in m.bad))
        bad = [w for w in [3 + i for i in range(n_state)] + [28 + j for j in range(n_part)]
               if (s, w) in m.bad]
        if bad:
            exp["clear"] = True
            exp["ecc_word"] = bad[0]
        return exp

    def apply_restore(self, a, op, exp):
        s = op["slot"]
        if op["op"] == OP_RESTORE or op["op"] == OP_PREFIX:
            if a.resident is not None and a.resident != s:
                a.resident = None
        if exp["clear"]:
            self.model.clear(s)
            self.drop_resident(s)

    def apply_commit(self, a, op):
        m = self.model
        s = op["slot"]
        dbl = op.get("double", set())
        hdr = op["hdr"]
        fields = cm.unpack_header(hdr)
        if op["opcode"] == OPC_INIT and fields["keyed"]:
            fields["key_gen"] = self.key_gen[fields["key_slot"]]
            hdr = cm.pack_header(**fields)
        mode = op["mode"]
        fill = op["opcode"] == OPC_INIT
        n_state = state_words(mode)
        n_part = part_words(fields["part_bytes"])
        m.write(s, 1, op["byte_cnt"] & cm.WORD_MASK, 1 in dbl)
        m.write(s, 2, op["byte_cnt"] >> 64, 2 in dbl)
        for i in range(25):
            w = 3 + i
            if op["state_wr"] and i < n_state:
                data = op["state"][i]
                if mode in SHA256_FAMILY:
                    data &= 0xFFFFFFFF
                m.write(s, w, data, w in dbl)
            elif fill:
                m.write(s, w, 0, w in dbl)
        for j in range(21):
            w = 28 + j
            if j < n_part:
                m.write(s, w, op["tail"][j], w in dbl)
            elif fill:
                m.write(s, w, 0, w in dbl)
        m.write(s, 0, hdr, 0 in dbl)
        m.valid[s] = True
        for b in self.agents:
            if b is not a and b.resident == s:
                b.resident = None
        # A commit without state words leaves the resident slot as it was (a commit request
        # without state_kept has cleared it already).
        if op["state_wr"]:
            a.resident = s

    def drop_resident(self, s, keep=None):
        for b in self.agents:
            if b is not keep and b.resident == s:
                b.resident = None

    # ---------------------------------------------------------------------------------------
    # Cycle loop
    # ---------------------------------------------------------------------------------------
    def _start_op(self, a):
        if a.cur is None and a.ops:
            a.cur = a.ops.pop(0)
            a.cur["phase"] = "load" if a.cur["op"] == OP_COMMIT else "req"
            a.cur["load_i"] = 0
            a.cur["tail_i"] = 0
            a.cur["got_words"] = []
            a.cur["got_parts"] = []
            a.cur["ecc_pulses"] = []

    def _req_value(self, op):
        return pack(REQ_FIELDS, op=op["op"], slot=op["slot"], opcode=op.get("opcode", 0),
                    mode=op.get("mode", 0), msg_len=op.get("msg_len", 0),
                    state_kept=int(op.get("state_kept", 0)),
                    state_wr=int(op.get("state_wr", 0)), hdr=op.get("hdr", 0),
                    byte_cnt=op.get("byte_cnt", 0))

    async def run(self, max_cycles):
        """Runs until every agent's queue is empty; fails past max_cycles."""
        dut = self.dut
        rng = self.rng
        rw, ww, bw, ew = width(RSP_FIELDS), width(WORD_FIELDS), width(BEAT_FIELDS), 15
        qw = width(REQ_FIELDS)
        while True:
            await FallingEdge(dut.clk_i)
            self.cycle += 1
            if self.cycle > max_cycles:
                raise AssertionError(f"context store bench: cycle watchdog ({max_cycles}) "
                                     f"with agents busy: "
                                     f"{[(a.e, a.cur and a.cur['phase']) for a in self.agents]}")
            for a in self.agents:
                self._start_op(a)
            if not any(a.busy() for a in self.agents) and not self.gen_write:
                return
            # Inputs of this cycle.
            req_valid, reqs = 0, [0] * self.n
            tail_valid, tails = 0, [0] * self.n
            state_we = None
            for a in self.agents:
                op = a.cur
                if op is None:
                    continue
                if op["phase"] == "load":
                    n_state = state_words(op["mode"]) if op.get("state_wr") else 0
                    if op["load_i"] < n_state:
                        if state_we is None:
                            state_we = (a.e, op["load_i"], op["state"][op["load_i"]])
                            op["load_i"] += 1
                    else:
                        n_tail = len(op.get("tail", []))
                        if op["tail_i"] < n_tail:
                            tail_valid |= 1 << a.e
                            tails[a.e] = pack(BEAT_FIELDS, data=op["tail"][op["tail_i"]], keep=8,
                                              last=int(op["tail_i"] == n_tail - 1))
                            op["tail_i"] += 1
                        else:
                            op["phase"] = "req"
                if op["phase"] == "req":
                    req_valid |= 1 << a.e
                    reqs[a.e] = self._req_value(op)
            dut.eng_ctx_req_valid_i.value = req_valid
            dut.eng_ctx_req_i.value = self._vec(reqs, qw)
            dut.pad_ctx_tail_valid_i.value = tail_valid
            dut.pad_ctx_tail_i.value = self._vec(tails, bw)
            if state_we is not None:
                dut.tb_state_we_i.value = 1
                dut.tb_state_eng_i.value = state_we[0]
                dut.tb_state_idx_i.value = state_we[1]
                dut.tb_state_data_i.value = state_we[2]
            else:
                dut.tb_state_we_i.value = 0
            if self.gen_write:
                slot, gen = self.gen_write.pop(0)
                dut.tb_gen_we_i.value = 1
                dut.tb_gen_slot_i.value = slot
                dut.tb_gen_i.value = gen
                self.key_gen[slot] = gen
            else:
                dut.tb_gen_we_i.value = 0
            rdy = lambda: int(rng.random() < self.ready_prob)
            dut.ctx_eng_rsp_ready_i.value = sum(rdy() << e for e in range(self.n))
            dut.ctx_core_ready_i.value = sum(rdy() << e for e in range(self.n))
            dut.ctx_pad_part_ready_i.value = sum(rdy() << e for e in range(self.n))
            dut.tb_rd_ok_i.value = sum(int(rng.random() < self.rd_ok_prob) << e
                                       for e in range(self.n))
            # Double-error injection aimed at chosen RAM words (the write strobe of this cycle
            # is a register output, settled at the falling edge).
            inj = 0
            if self.inj_double_words and int(dut.u_ctx.ram_wr_en.value):
                if int(dut.u_ctx.ram_addr_mux.value) in self.inj_double_words:
                    inj = 1
            dut.ras_ctx_inj_double_i.value = inj
            await ReadOnly()
            # Outputs and handshakes of this cycle.
            req_ready = int(dut.eng_ctx_req_ready_o.value)
            rsp_valid = int(dut.ctx_eng_rsp_valid_o.value)
            rsp_ready = int(dut.ctx_eng_rsp_ready_i.value)
            st_valid = int(dut.ctx_core_valid_o.value)
            st_ready = int(dut.ctx_core_ready_i.value)
            pt_valid = int(dut.ctx_pad_part_valid_o.value)
            pt_ready = int(dut.ctx_pad_part_ready_i.value)
            ecc = int(dut.ctx_eng_ecc_err_o.value)
            if int(dut.ctx_ras_err_valid_o.value):
                self.ras_reports.append(unpack(ERR_FIELDS, int(dut.ctx_ras_err_o.value)))
            for a in self.agents:
                e, op = a.e, a.cur
                if op is None:
                    if (rsp_valid >> e) & 1 or (st_valid >> e) & 1 or (pt_valid >> e) & 1:
                        self.errors.append(f"engine {e}: output without a transfer at cycle "
                                           f"{self.cycle}")
                    continue
                if (ecc >> e) & 1:
                    op["ecc_pulses"].append(self.cycle)
                if op["phase"] == "req" and (req_ready >> e) & 1:
                    op["t_req"] = self.cycle
                    op["phase"] = "rsp"
                    # A request without state_kept says the core has run a pass since the
                    # engine's last commit: the engine's resident slot is cleared (context
                    # store specification, "Context affinity").
                    if not op.get("state_kept", 0):
                        a.resident = None
                    if op["op"] in (OP_RESTORE, OP_PREFIX) and "exp_status" not in op:
                        op["exp"] = self.expect_restore(a, op)
                    continue
                if (st_valid >> e) & 1 and (st_ready >> e) & 1:
                    op["got_words"].append(unpack(WORD_FIELDS, self._slice(
                        dut.ctx_core_word_o, e, ww)))
                    op["t_last"] = self.cycle
                if (pt_valid >> e) & 1 and (pt_ready >> e) & 1:
                    op["got_parts"].append(unpack(BEAT_FIELDS, self._slice(
                        dut.ctx_pad_part_o, e, bw)))
                    op["t_last"] = self.cycle
                if op["phase"] == "rsp" and (rsp_valid >> e) & 1 and (rsp_ready >> e) & 1:
                    op["rsp"] = unpack(RSP_FIELDS, self._slice(dut.ctx_eng_rsp_o, e, rw))
                    op["t_rsp"] = self.cycle
                    op["phase"] = "words"
                if op["phase"] == "words" and self._words_done(op):
                    self._finish(a, op)
                    a.cur = None

    def _words_done(self, op):
        if op["op"] not in (OP_RESTORE, OP_PREFIX) or "exp_status" in op:
            return True
        exp = op["exp"]
        if op["rsp"]["status"] != ST_OK:
            return True
        return (len(op["got_words"]) >= len(exp["words"])
                and len(op["got_parts"]) >= len(exp["parts"]))

    def _finish(self, a, op):
        e = a.e
        name = f"engine {e} cycle {self.cycle} op {op['op']} slot {op['slot']}"
        rsp = op["rsp"]
        a.log.append(op)
        if os.environ.get("CTX_DEBUG"):
            print(f"{name}: status {rsp['status']:#x} opcode {op.get('opcode', 0):#x}")
        if op["op"] in (OP_RESTORE, OP_PREFIX) and "exp_status" not in op:
            exp = op["exp"]
            self.stats["prefix" if op["op"] == OP_PREFIX else "restore"] += 1
            if rsp["status"] != exp["status"]:
                self.errors.append(f"{name}: status {rsp['status']:#x} != {exp['status']:#x}")
            elif exp["status"] == ST_OK:
                if rsp["hdr"] != exp["hdr"]:
                    self.errors.append(f"{name}: header {rsp['hdr']:#x} != {exp['hdr']:#x}")
                if rsp["byte_cnt"] != exp["cnt"]:
                    self.errors.append(f"{name}: count {rsp['byte_cnt']:#x} != {exp['cnt']:#x}")
                if rsp["state_skip"] != exp["skip"]:
                    self.errors.append(f"{name}: state_skip {rsp['state_skip']} != {exp['skip']}")
                self.stats["skip"] += exp["skip"]
                got = [(w["idx"], w["data"], w["last"]) for w in op["got_words"]]
                want = [(i, d, l) for i, d, l, bad in exp["words"]]
                if len(got) != len(want):
                    self.errors.append(f"{name}: {len(got)} state words, expected {len(want)}")
                for g, (i, d, l, bad) in zip(got, exp["words"]):
                    if not bad and g != (i, d, l):
                        self.errors.append(f"{name}: state word {g} != {(i, d, l)}")
                        break
                gotp = op["got_parts"]
                if len(gotp) != len(exp["parts"]):
                    self.errors.append(f"{name}: {len(gotp)} partial words, expected "
                                       f"{len(exp['parts'])}")
                for g, (d, keep, last, bad) in zip(gotp, exp["parts"]):
                    if (g["keep"], g["last"], g["poison"]) != (keep, last, int(bad)) or \
                            (not bad and g["data"] != d):
                        self.errors.append(f"{name}: partial word {g} != "
                                           f"{(hex(d), keep, last, bad)}")
                        break
                if exp["ecc_word"] is not None:
                    self.stats["ecc"] += 1
                    if not op["ecc_pulses"]:
                        self.errors.append(f"{name}: no ecc_err pulse for word "
                                           f"{exp['ecc_word']}")
            if exp["status"] == ST_CTX_INVALID:
                self.stats["invalid"] += 1
            if exp["status"] == ST_KEY_CHANGED:
                self.stats["key_changed"] += 1
            if exp["status"] == ST_ECC_CTX:
                self.stats["ecc"] += 1
            self.apply_restore(a, op, exp)
            op["done_status"] = rsp["status"]
            if "then" in op:
                op["then"](op, rsp)
        elif "exp_status" in op:
            # A refused transfer (a slot past the configuration's count): nothing changes.
            if rsp["status"] != op["exp_status"]:
                self.errors.append(f"{name}: status {rsp['status']:#x} != "
                                   f"{op['exp_status']:#x}")
        else:
            if rsp["status"] != ST_OK:
                self.errors.append(f"{name}: status {rsp['status']:#x} of a commit, clear or "
                                   f"release")
            if op["op"] == OP_COMMIT:
                self.stats["commit"] += 1
                self.apply_commit(a, op)
            elif op["op"] == OP_CLEAR:
                self.stats["clear"] += 1
                self.model.clear(op["slot"])
                self.drop_resident(op["slot"])
            else:
                self.stats["release"] += 1
