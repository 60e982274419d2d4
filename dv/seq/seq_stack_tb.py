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
* stk_ras_inj_done_o pulses once per injection.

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

    async def start(self):
        dut = self.dut
        for sig in (dut.clear_i, dut.words_i, dut.push_i, dut.push_val_i, dut.pop_i,
                    dut.ras_stk_inj_wr_i, dut.ras_stk_inj_wmask_i, dut.ras_stk_inj_rd_i,
                    dut.ras_stk_inj_rmask_i, dut.ras_stk_scrub_valid_i,
                    dut.ras_stk_scrub_addr_i):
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
        for _ in range(64):
            await RisingEdge(dut.clk_i)
            await ReadOnly()
            if not int(dut.busy_o.value):
                return
        raise AssertionError("stack busy for 64 cycles")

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
