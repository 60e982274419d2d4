"""hce_seq_stack: node pushes and pops under scrubbing, injection, error reports.

Rules checked (chain and tree sequencer microarchitecture, section "Node stack"; RAS unit
microarchitecture, sections "Scrubbing" and "Injection"; the stack's port contract):

* a pop returns the W words of the node pushed last and not yet popped, byte for byte, for
  W = 1 to 8, with scrub requests for random addresses arriving at random under the traffic;
* a scrub request is always granted (a word that holds no node with no access) once a cycle
  with no node operation comes, and with no injection there is no error report;
* a single-bit write injection (one codeword bit of the next node word written) is corrected:
  the node pops right, at least one corrected report (by the scrubber or the pop) names its
  word, and the job's error flag stays 0;
* a double-bit write injection: the pop of that node sets ecc_err_o with err_addr_o the word's
  address, and an uncorrectable report names it (the scrubber's has scrub = 1 and no
  write-back); clear_i clears the flag;
* a double-bit read injection applies to the next pop read (not to a scrub read): that pop
  sets ecc_err_o, and the stored word stays right (a later pop of it after a new push is
  clean);
* stk_ras_inj_done_o pulses once per injection;
* spill and refill (sequencer document, "Window, spill and refill" and "Spill and refill
  interfaces"): with C = floor(64 / W) nodes in the RAM, a push at depth d >= C sends the node
  at position d - C with offset (d - C) x 8W, its W words in memory order, and a pop that leaves
  d' >= C requests position d' - C back (offset (d' - C) x 8W, 8W bytes) only when every spill
  has its response; pops return the pushed nodes byte for byte through any number of spills and
  refills under random spill backpressure, response and refill latency;
* the first failing spill response (ST_WR_*) or poisoned refill word (ST_RD_*) sets xfer_err_o
  with its status, no spill or refill request follows it, and quiet_o rises once every spill
  has its response and every requested refill has landed.

Expected values come from the model in this file (a list of nodes per job), never from the
design. Every run prints its seed (hce_sim) and has a cycle watchdog.
"""

import os
import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, FallingEdge, ReadOnly, RisingEdge

STACK_WORDS = 64      # hce_pkg::STK_WORDS
DATA_BITS = 64        # hce_pkg::STK_WORD_W
CODE_BITS = 72        # with the 8 SECDED check bits
WATCHDOG_CYCLES = 400_000
SCRUB_WAIT_MAX = 2_000


class StackTb:
    """Drives the stack's ports and watches its RAS outputs."""

    def __init__(self, dut):
        self.dut = dut
        seed = int(os.environ.get("HCE_SEED", "1"), 0)
        dut._log.warning("seq_stack_tb: HCE_SEED=%d", seed)
        self.rng = random.Random(seed)
        self.reports = []    # (corr, uncorr, scrub, addr)
        self.inj_done = 0
        self.scrub_grants = 0
        self.scrub_on = True
        self.scrub_focus = []  # addresses the scrubber picks half the time, when set
        self.cycle = 0
        self.left = [None] * 8  # the words of the running pop, by index in the node
        self.idle_wait = 64  # cycles a push or pop may keep the stack busy

    async def start(self):
        dut = self.dut
        for sig in (dut.clear_i, dut.words_i, dut.push_i, dut.push_val_i, dut.pop_i,
                    dut.ras_stk_inj_wr_i, dut.ras_stk_inj_wmask_i, dut.ras_stk_inj_rd_i,
                    dut.ras_stk_inj_rmask_i, dut.ras_stk_scrub_valid_i,
                    dut.ras_stk_scrub_addr_i, dut.stop_i, dut.spill_ready_i,
                    dut.spill_done_valid_i, dut.spill_done_sts_i, dut.rf_req_ready_i,
                    dut.rf_dat_valid_i, dut.rf_dat_i):
            sig.value = 0
        dut.rst_ni.value = 0
        cocotb.start_soon(Clock(dut.clk_i, 2500, unit="ps").start())
        await ClockCycles(dut.clk_i, 4)
        dut.rst_ni.value = 1
        cocotb.start_soon(self._monitor())
        cocotb.start_soon(self._scrubber())

    async def _monitor(self):
        dut = self.dut
        # Sampled in the middle of each cycle, after the drivers' falling-edge updates: a
        # pulse seen here takes effect at the next rising edge.
        while True:
            await FallingEdge(dut.clk_i)
            await ReadOnly()
            self.cycle += 1
            if self.cycle > WATCHDOG_CYCLES:
                raise AssertionError(f"watchdog: {WATCHDOG_CYCLES} cycles")
            if int(dut.stk_ras_err_valid_o.value):
                err = int(dut.stk_ras_err_o.value)
                self.reports.append(((err >> 8) & 1, (err >> 7) & 1, (err >> 6) & 1,
                                     err & 0x3F))
            if int(dut.stk_ras_inj_done_o.value):
                self.inj_done += 1
            if int(dut.left_valid_o.value):
                idx = int(dut.left_idx_o.value)
                assert self.left[idx] is None, f"popped word {idx} given twice"
                self.left[idx] = int(dut.left_word_o.value)

    async def _scrubber(self):
        """Scrub requests for random addresses, each held until granted, random gaps."""
        dut = self.dut
        rng = self.rng
        while True:
            await ClockCycles(dut.clk_i, rng.randint(1, 12))
            if not self.scrub_on:
                continue
            await FallingEdge(dut.clk_i)
            if self.scrub_focus and rng.random() < 0.5:
                dut.ras_stk_scrub_addr_i.value = rng.choice(self.scrub_focus)
            else:
                dut.ras_stk_scrub_addr_i.value = rng.randrange(STACK_WORDS)
            dut.ras_stk_scrub_valid_i.value = 1
            # Lowest priority: a request waits while node operations follow each other with no
            # free cycle (the step control leaves a pass of 24 cycles or more between them).
            for _ in range(SCRUB_WAIT_MAX):
                await ReadOnly()
                granted = int(dut.ras_stk_scrub_ready_o.value)
                await FallingEdge(dut.clk_i)
                if granted:
                    break
            else:
                raise AssertionError(f"scrub request not granted within {SCRUB_WAIT_MAX} "
                                     f"cycles")
            self.scrub_grants += 1
            dut.ras_stk_scrub_valid_i.value = 0

    async def clear(self, words):
        dut = self.dut
        await FallingEdge(dut.clk_i)
        dut.words_i.value = words
        dut.clear_i.value = 1
        await FallingEdge(dut.clk_i)
        dut.clear_i.value = 0

    async def _wait_idle(self):
        dut = self.dut
        for _ in range(self.idle_wait):
            await RisingEdge(dut.clk_i)
            await ReadOnly()
            if not int(dut.busy_o.value):
                return
        raise AssertionError(f"stack busy for {self.idle_wait} cycles")

    async def push(self, node):
        dut = self.dut
        await FallingEdge(dut.clk_i)
        dut.push_val_i.value = int.from_bytes(node.ljust(64, b"\0"), "little")
        dut.push_i.value = 1
        await FallingEdge(dut.clk_i)
        dut.push_i.value = 0
        await self._wait_idle()

    async def pop(self, words):
        """The popped node's W words, each given once with its index, word 0 first."""
        dut = self.dut
        await FallingEdge(dut.clk_i)
        self.left = [None] * 8
        dut.pop_i.value = 1
        await FallingEdge(dut.clk_i)
        dut.pop_i.value = 0
        await self._wait_idle()
        await FallingEdge(dut.clk_i)
        got = self.left[:words]
        assert None not in got and self.left[words:] == [None] * (8 - words), (
            f"pop of {words} words gave words {[w is not None for w in self.left]}")
        return b"".join(w.to_bytes(8, "little") for w in got)

    def mask(self, double):
        b0 = self.rng.randrange(DATA_BITS)
        if not double:
            return 1 << b0
        b1 = (b0 + self.rng.randrange(1, CODE_BITS)) % CODE_BITS
        return (1 << b0) | (1 << b1)

    async def arm(self, read, double):
        """Hold an injection mask until the done pulse (the RAS injector's behaviour)."""
        dut = self.dut
        await FallingEdge(dut.clk_i)
        en, msk = ((dut.ras_stk_inj_rd_i, dut.ras_stk_inj_rmask_i) if read else
                   (dut.ras_stk_inj_wr_i, dut.ras_stk_inj_wmask_i))
        msk.value = self.mask(double)
        en.value = 1
        done = self.inj_done

        async def hold():
            # The monitor counts the done pulse mid-cycle; the masked access is taken at the
            # next rising edge, and the mask is dropped at the falling edge after it.
            while self.inj_done == done:
                await RisingEdge(dut.clk_i)
            await FallingEdge(dut.clk_i)
            en.value = 0
            msk.value = 0
        return cocotb.start_soon(hold())


def node_bytes(rng, words):
    return bytes(rng.randrange(256) for _ in range(8 * words))


@cocotb.test(timeout_time=200, timeout_unit="ms")
async def stack_traffic(dut):
    """Random pushes and pops for every W, under scrubbing, with no injection."""
    tb = StackTb(dut)
    rng = tb.rng
    await tb.start()
    for job in range(24):
        words = 1 + job % 8
        cap = STACK_WORDS // words
        await tb.clear(words)
        model = []
        for _ in range(rng.randint(20, 120)):
            if model and (len(model) == cap or rng.random() < 0.45):
                got = await tb.pop(words)
                exp = model.pop()
                assert got == exp, (f"job {job} W {words}: popped {got.hex()}, "
                                    f"expected {exp.hex()}")
            else:
                node = node_bytes(rng, words)
                await tb.push(node)
                model.append(node)
            if rng.random() < 0.5:
                await ClockCycles(dut.clk_i, rng.randint(1, 6))
        assert not int(dut.ecc_err_o.value), f"job {job}: ecc_err_o set with no injection"
    assert not tb.reports, f"error reports with no injection: {tb.reports}"
    assert tb.scrub_grants > 100, f"only {tb.scrub_grants} scrub grants: scrubbing not exercised"
    dut._log.warning("stack_traffic: %d scrub grants, no error report", tb.scrub_grants)


@cocotb.test(timeout_time=200, timeout_unit="ms")
async def stack_inject(dut):
    """Single- and double-bit write injections and double-bit read injections, with the
    scrubber aimed at the injected node half the time."""
    tb = StackTb(dut)
    rng = tb.rng
    await tb.start()
    scrub_fixed = 0
    scrub_uncorr = 0
    for case in range(24):
        kind = ("wr1", "wr2", "rd2")[case % 3]
        words = rng.randint(1, 8)
        await tb.clear(words)
        tb.reports.clear()
        done_before = tb.inj_done
        below = [node_bytes(rng, words) for _ in range(rng.randint(0, 3))]
        for node in below:
            await tb.push(node)
        sp_words = len(below) * words
        victim = node_bytes(rng, words)
        tb.scrub_focus = [sp_words]
        if kind != "rd2":
            hold = await tb.arm(read=False, double=(kind == "wr2"))
            await tb.push(victim)          # word 0 of the victim takes the mask
            await hold
            # Let the scrubber meet the victim's word 0 before its pop.
            for _ in range(400):
                await ClockCycles(dut.clk_i, 1)
                if any(r[2] for r in tb.reports):
                    break
            await ClockCycles(dut.clk_i, 3)
            if kind == "wr2" and any(r[2] for r in tb.reports):
                # An uncorrectable word found by the scrubber does not end the job.
                scrub_uncorr += 1
                assert not int(dut.ecc_err_o.value), (f"case {case}: the scrubber's "
                                                      f"uncorrectable word set ecc_err_o")
            if kind == "wr1" and any(r[2] for r in tb.reports):
                scrub_fixed += 1
        else:
            await tb.push(victim)
            # The read mask stays armed over scrub reads of the victim until the pop.
            hold = await tb.arm(read=True, double=True)
            await ClockCycles(dut.clk_i, rng.randint(20, 120))
        got = await tb.pop(words)
        if kind == "rd2":
            await hold
        tb.scrub_focus = []
        assert tb.inj_done == done_before + 1, (f"case {case} {kind}: "
                                                f"{tb.inj_done - done_before} done pulses")
        await ClockCycles(dut.clk_i, 3)
        ecc = int(dut.ecc_err_o.value)
        if kind == "wr1":
            assert got == victim, f"case {case}: corrected pop {got.hex()} != {victim.hex()}"
            assert not ecc, f"case {case}: ecc_err_o set by a single-bit error"
            corr = [r for r in tb.reports if r[0] and r[3] == sp_words]
            assert corr, f"case {case}: no corrected report for word {sp_words}: {tb.reports}"
            if corr[0][2]:
                # Written back corrected by the scrubber: the pop read it clean.
                assert len(corr) == 1, f"case {case}: the write-back left the error: {corr}"
        else:
            assert ecc, f"case {case} {kind}: ecc_err_o not set by a double-bit error"
            pop_read = [r for r in tb.reports if r[1] and not r[2]]
            assert pop_read, f"case {case} {kind}: no uncorrectable pop report: {tb.reports}"
            # A write mask lands on the victim's word 0, a read mask on the pop's first read,
            # which is word 0 too (a pop reads its words upwards).
            assert int(dut.err_addr_o.value) == sp_words and pop_read[0][3] == sp_words, (
                f"case {case} {kind}: err_addr_o {int(dut.err_addr_o.value)}, report "
                f"{pop_read[0]}, expected word {sp_words}")
        for node in reversed(below):
            got = await tb.pop(words)
            assert got == node, f"case {case}: node below the victim {got.hex()} != {node.hex()}"
        if kind == "rd2":
            # The stored word was never wrong: the same words pushed again pop clean.
            await tb.clear(words)
            tb.reports.clear()
            for node in below + [victim]:
                await tb.push(node)
            for node in reversed(below + [victim]):
                assert await tb.pop(words) == node
            assert not int(dut.ecc_err_o.value) and not tb.reports, (
                f"case {case}: a read injection left an error in the RAM: {tb.reports}")
    assert scrub_fixed and scrub_uncorr, (f"the scrubber corrected {scrub_fixed} and found "
                                          f"{scrub_uncorr} uncorrectable injected words: both "
                                          f"must happen")
    await tb.clear(1)
    await ClockCycles(dut.clk_i, 2)
    assert not int(dut.ecc_err_o.value), "clear_i did not clear ecc_err_o"
    dut._log.warning("stack_inject: 24 injections, %d scrub grants, %d scrub write-backs, %d "
                     "uncorrectable words found by the scrubber", tb.scrub_grants, scrub_fixed,
                     scrub_uncorr)


# ---- spill and refill ----------------------------------------------------------------------
ST_OK = 0x00
ST_RD_SLVERR = 0x03
ST_RD_DECERR = 0x04
ST_WR_SLVERR = 0x05
ST_WR_DECERR = 0x06
SPILL_OFF_BITS = 16
RF_LEN_BITS = 7


def capacity(words):
    """C: the nodes of W words that the 64 stack words hold (sequencer document)."""
    return STACK_WORDS // words


class SpillMemory:
    """The spill area behind the stack's spill and refill ports: takes spill words with random
    backpressure, answers each spill write after a random latency, in issue order (the write
    DMA's dones), serves each refill request after a random latency from what was written, in
    request order. Faults: the spill with a given index answers a status; the refill with a
    given index returns its words poisoned with a status."""

    def __init__(self, tb, words):
        self.tb = tb
        self.words = words
        self.area = {}           # offset -> the node's bytes
        self.spills = []         # (offset, bytes) in issue order
        self.refills = []        # offset of each request, in order
        self.done_due = []       # cycles at which each outstanding spill answers
        self.spill_fault = None  # (index, status)
        self.refill_fault = None
        self.dones = 0
        self.cur = []            # words of the spill being received
        self.cur_off = None
        self.running = True
        self.fail_cycle = None   # when the first failure reached the stack

    def start(self):
        cocotb.start_soon(self._spill_port())
        cocotb.start_soon(self._done_port())
        cocotb.start_soon(self._refill_port())

    async def _spill_port(self):
        dut = self.tb.dut
        rng = self.tb.rng
        while self.running:
            await FallingEdge(dut.clk_i)
            dut.spill_ready_i.value = 1 if rng.random() < 0.6 else 0
            await ReadOnly()
            if int(dut.spill_valid_o.value) and int(dut.spill_ready_i.value):
                beat = int(dut.spill_o.value)
                off = beat >> 72
                assert (beat >> 65) & 0x7F == 8 * self.words, "spill word with a wrong length"
                data = (beat >> 1) & ((1 << 64) - 1)
                last = beat & 1
                if not self.cur:
                    self.cur_off = off
                assert off == self.cur_off, f"spill word offset {off}, node's {self.cur_off}"
                self.cur.append(data)
                if last:
                    assert len(self.cur) == self.words, (
                        f"spill of {len(self.cur)} words, W = {self.words}")
                    node = b"".join(w.to_bytes(8, "little") for w in self.cur)
                    self.spills.append((self.cur_off, node))
                    self.area[self.cur_off] = node
                    self.done_due.append(self.tb.cycle + rng.randint(1, 60))
                    self.cur = []

    async def _done_port(self):
        dut = self.tb.dut
        while self.running:
            await FallingEdge(dut.clk_i)
            dut.spill_done_valid_i.value = 0
            if self.done_due and self.tb.cycle >= self.done_due[0]:
                self.done_due.pop(0)
                sts = ST_OK
                if self.spill_fault and self.spill_fault[0] == self.dones:
                    sts = self.spill_fault[1]
                    self.fail_cycle = self.tb.cycle
                self.dones += 1
                dut.spill_done_sts_i.value = sts
                dut.spill_done_valid_i.value = 1

    async def _refill_port(self):
        dut = self.tb.dut
        rng = self.tb.rng
        while self.running:
            await FallingEdge(dut.clk_i)
            dut.rf_req_ready_i.value = 1 if rng.random() < 0.5 else 0
            await ReadOnly()
            if not (int(dut.rf_req_valid_o.value) and int(dut.rf_req_ready_i.value)):
                continue
            req = int(dut.rf_req_o.value)
            off, length = req >> RF_LEN_BITS, req & ((1 << RF_LEN_BITS) - 1)
            assert length == 8 * self.words, f"refill of {length} bytes, W = {self.words}"
            assert self.fail_cycle is None or self.tb.cycle <= self.fail_cycle + 1, (
                f"refill of offset {off} requested {self.tb.cycle - self.fail_cycle} cycles "
                f"after a failed transfer")
            assert not self.done_due, (f"refill of offset {off} requested with "
                                       f"{len(self.done_due)} spill writes unanswered")
            assert off in self.area, f"refill of offset {off}, never spilled"
            index = len(self.refills)
            self.refills.append(off)
            node = self.area[off]
            fault = self.refill_fault if (self.refill_fault and
                                          self.refill_fault[0] == index) else None
            cocotb.start_soon(self._serve(node, fault, rng.randint(2, 80), index))

    async def _serve(self, node, fault, delay, index):
        dut = self.tb.dut
        rng = self.tb.rng
        # Refills are served in request order: wait for the ones before.
        while getattr(self, "served", 0) != index:
            await RisingEdge(dut.clk_i)
        await ClockCycles(dut.clk_i, delay)
        for w in range(self.words):
            while rng.random() < 0.3:
                await FallingEdge(dut.clk_i)
            await FallingEdge(dut.clk_i)
            word = int.from_bytes(node[8 * w:8 * w + 8], "little")
            poison = 1 if fault else 0
            sts = fault[1] if fault else ST_OK
            last = 1 if w == self.words - 1 else 0
            dut.rf_dat_i.value = (word << 10) | (last << 9) | (poison << 8) | sts
            dut.rf_dat_valid_i.value = 1
            while True:
                await ReadOnly()
                taken = int(dut.rf_dat_ready_o.value)
                await FallingEdge(dut.clk_i)
                if taken:
                    if fault and self.fail_cycle is None:
                        self.fail_cycle = self.tb.cycle
                    break
            dut.rf_dat_valid_i.value = 0
        self.served = index + 1


async def spill_job(tb, words, ops, fault=None):
    """One job of random pushes and pops reaching past C; returns the memory model."""
    dut = tb.dut
    rng = tb.rng
    cap = capacity(words)
    await tb.clear(words)
    mem = SpillMemory(tb, words)
    if fault:
        kind, index, sts = fault
        if kind == "spill":
            mem.spill_fault = (index, sts)
        else:
            mem.refill_fault = (index, sts)
    mem.start()
    model = []
    exp_spills = []
    exp_refills = []
    depth_max = min(cap + rng.randint(2, 6), 30)
    err = False
    for _ in range(ops):
        if int(dut.xfer_err_o.value):
            err = True
            break
        go_up = len(model) < depth_max and (not model or rng.random() < 0.55)
        if go_up:
            node = node_bytes(rng, words)
            if len(model) >= cap:
                exp_spills.append(((len(model) - cap) * 8 * words, model[len(model) - cap]))
            await tb.push(node)
            model.append(node)
        else:
            got = await tb.pop(words)
            exp = model.pop()
            if int(dut.xfer_err_o.value):
                err = True
                break
            assert got == exp, (f"W {words}: popped {got.hex()} at depth {len(model) + 1}, "
                                f"expected {exp.hex()}")
            if len(model) >= cap:
                exp_refills.append((len(model) - cap) * 8 * words)
        if rng.random() < 0.3:
            await ClockCycles(dut.clk_i, rng.randint(1, 30))
    # The stack goes quiet: every spill answered, every requested refill landed.
    for _ in range(2000):
        await RisingEdge(dut.clk_i)
        if int(dut.xfer_err_o.value):
            dut.stop_i.value = 1
        await ReadOnly()
        if int(dut.quiet_o.value) and not mem.done_due and (
                len(mem.refills) == getattr(mem, "served", 0)):
            break
    else:
        raise AssertionError(f"W {words}: the stack did not go quiet")
    await ClockCycles(dut.clk_i, 20)
    mem.running = False
    await ClockCycles(dut.clk_i, 2)
    await FallingEdge(dut.clk_i)
    dut.stop_i.value = 0
    for sig in (dut.spill_ready_i, dut.spill_done_valid_i, dut.rf_req_ready_i,
                dut.rf_dat_valid_i):
        sig.value = 0
    return mem, exp_spills, exp_refills, err


@cocotb.test(timeout_time=400, timeout_unit="ms")
async def stack_spill(dut):
    """Pushes and pops past the RAM's capacity for W = 3 to 8, under scrubbing: every spill's
    offset and words, every refill's offset, and every popped node."""
    tb = StackTb(dut)
    rng = tb.rng
    tb.idle_wait = 2_000
    await tb.start()
    total_spills = total_refills = 0
    for job in range(12):
        words = 3 + job % 6
        mem, exp_spills, exp_refills, err = await spill_job(tb, words, rng.randint(60, 160))
        assert not err, f"job {job}: xfer_err_o set with no fault"
        assert mem.spills == exp_spills, (
            f"job {job} W {words}: spills {[(o, n.hex()) for o, n in mem.spills]}, expected "
            f"{[(o, n.hex()) for o, n in exp_spills]}")
        assert mem.refills == exp_refills, (f"job {job} W {words}: refills {mem.refills}, "
                                            f"expected {exp_refills}")
        assert not int(dut.ecc_err_o.value), f"job {job}: ecc_err_o set with no injection"
        total_spills += len(mem.spills)
        total_refills += len(mem.refills)
    assert total_spills > 20 and total_refills > 20, (
        f"{total_spills} spills and {total_refills} refills: spill and refill not exercised")
    assert not tb.reports, f"error reports with no injection: {tb.reports}"
    dut._log.warning("stack_spill: %d spills, %d refills, %d scrub grants", total_spills,
                     total_refills, tb.scrub_grants)


@cocotb.test(timeout_time=400, timeout_unit="ms")
async def stack_spill_errors(dut):
    """A failing spill response or a poisoned refill: xfer_err_o with that status, no spill or
    refill request after it, and the stack goes quiet."""
    tb = StackTb(dut)
    rng = tb.rng
    tb.idle_wait = 2_000
    await tb.start()
    for case in range(8):
        kind = ("spill", "refill")[case % 2]
        sts = ((ST_WR_SLVERR, ST_WR_DECERR) if kind == "spill" else
               (ST_RD_SLVERR, ST_RD_DECERR))[(case >> 1) % 2]
        words = rng.randint(6, 8)
        mem, _, _, err = await spill_job(tb, words, 400, fault=(kind, rng.randint(0, 2), sts))
        assert err and int(dut.xfer_err_o.value), (f"case {case} {kind}: xfer_err_o not set "
                                                   f"({len(mem.spills)} spills, "
                                                   f"{len(mem.refills)} refills)")
        got = int(dut.xfer_sts_o.value)
        assert got == sts, f"case {case} {kind}: status 0x{got:02x}, expected 0x{sts:02x}"
        # SpillMemory fails a refill requested after the failure reached the stack.
        assert mem.fail_cycle is not None, f"case {case} {kind}: the fault was not reached"
    dut._log.warning("stack_spill_errors: 8 failing transfers")
