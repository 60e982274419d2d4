"""hce_ras_ram_cdc with four ports: one injection command injects exactly one access.

Rules checked (RAS unit microarchitecture, "Injection": "the next access", one access per
command, the crossing of the eclk RAMs' commands; "Not built yet", the node stack cell; the
cell's port contract):

* an armed command (ARM with ON_READ, DOUBLE, BIT0, BIT1) reaches the eclk side as an enable of
  its kind (write or read, never both) with the codeword mask decoded from the positions (a
  position at or above the codeword width flips nothing; DOUBLE with BIT1 = BIT0 one bit);
* while the command waits, the enable goes to every port but those above the lowest-numbered
  port that makes an access of that kind in the cycle, so exactly one port takes it: the
  lowest-numbered of those that access in the first cycle with any access, also when two to
  four ports access in that cycle;
* after the taken access every enable is low, and the done pulse reaches aclk once;
* a command disarmed before any access takes none: the enables fall and no done pulse comes;
* error reports ("Event crossings", "Drop count"; "Event intake": a logged event dropped counts
  in OVF_COUNT, and CORR is logged only while RAS_CTRL.LOG_CORR is 1): every report made on a
  port either reaches aclk as one event of its class or is dropped, and the drops given to aclk
  (a_drops_o) are exactly the dropped UNCORR reports, plus the dropped CORR reports while
  LOG_CORR is 1 (counted per class as reports made less events seen).

The ports are modelled in this file: each eclk cycle the bench picks which ports make an
access of each kind and reports a masked access (e_inj_done_i) for a port that accesses while
its enable of that kind is high, as the node stack does. Expected values come from these rules,
never from the design. Every run prints its seed and has a cycle watchdog (cocotb's timeout).
"""

import os
import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, FallingEdge, ReadOnly, RisingEdge, Timer

PORTS = 4
CODE_W = 72
ACLK_PS = 2000
ECLK_PS = 2500
ENABLE_WAIT_ECLK = 20      # ARM to the enable: 4 to 5 eclk cycles in the cell, with margin
DONE_WAIT_ACLK = 10        # done to aclk: 2 to 3 aclk cycles in the cell, with margin
SETTLE_ACLK = 40           # between commands: the disarm word crosses before the next ARM
COMMANDS = 200
REPORT_ECLK = 400          # eclk cycles of reports per LOG_CORR case
DROP_SETTLE_ACLK = 40      # the crossing's last events and drop counts reach aclk
EV_CLS_LSB = 41            # ras_event_t: err.cls (error word bits 26:24) above sq_index, scrub
CLASS_CORR = 1
CLASS_UNCORR = 2


def inj_word(armed, on_read, double, bit0, bit1):
    """hce_pkg::ras_inj_t (INJ_* register fields ARM, ON_READ, DOUBLE, BIT0, BIT1), packed."""
    return int(armed) << 18 | int(on_read) << 17 | int(double) << 16 | bit0 << 8 | bit1


def want_mask(double, bit0, bit1):
    mask = 1 << bit0 if bit0 < CODE_W else 0
    if double and bit1 < CODE_W:
        mask |= 1 << bit1
    return mask


class CdcTb:
    """Drives the command in aclk and the ports' accesses in eclk."""

    def __init__(self, dut):
        self.dut = dut
        seed = int(os.environ.get("HCE_SEED", "1"), 0)
        dut._log.warning("ras_ram_cdc_tb: HCE_SEED=%d", seed)
        self.rng = random.Random(seed)
        self.errors = []
        self.a_done = 0          # done pulses seen in aclk
        self.taken = []          # (kind, port) of every access the bench reported masked
        self.access_p = 0.0      # chance that a port accesses in a cycle
        self.hold_off = True     # no access at all (set while a command is to stay pending)
        self.burst = None        # (kind, ports): one cycle of accesses, then none

    async def start(self):
        dut = self.dut
        dut.a_inj_i.value = 0
        dut.a_log_corr_i.value = 0
        for sig in (dut.e_inj_wr_acc_i, dut.e_inj_rd_acc_i, dut.e_inj_done_i,
                    dut.e_err_valid_i, dut.e_err_uncorr_i, dut.e_err_scrub_i, dut.e_err_addr_i,
                    dut.e_err_job_i, dut.e_err_queue_i, dut.e_err_index_i):
            sig.value = 0
        dut.arst_ni.value = 0
        dut.erst_ni.value = 0
        cocotb.start_soon(Clock(dut.aclk_i, ACLK_PS, unit="ps").start())
        cocotb.start_soon(Clock(dut.eclk_i, ECLK_PS, unit="ps").start())
        await ClockCycles(dut.aclk_i, 8)
        dut.arst_ni.value = 1
        dut.erst_ni.value = 1
        cocotb.start_soon(self._ports())
        cocotb.start_soon(self._done_monitor())
        await ClockCycles(dut.aclk_i, 8)

    def error(self, text):
        if len(self.errors) < 20:
            self.dut._log.error(text)
        self.errors.append(text)

    async def _done_monitor(self):
        dut = self.dut
        while True:
            await RisingEdge(dut.aclk_i)
            await ReadOnly()
            if int(dut.a_inj_done_o.value):
                self.a_done += 1

    async def _ports(self):
        """Each eclk cycle: pick the accesses, read the enables they leave, report the masked
        access, and check the selection."""
        dut = self.dut
        rng = self.rng
        while True:
            await FallingEdge(dut.eclk_i)
            wr_acc = rd_acc = 0
            if self.burst is not None:
                kind, pattern = self.burst
                self.burst = None
                if kind == "wr":
                    wr_acc = pattern
                else:
                    rd_acc = pattern
            elif not self.hold_off:
                for p in range(PORTS):
                    if rng.random() < self.access_p:
                        wr_acc |= 1 << p
                    if rng.random() < self.access_p:
                        rd_acc |= 1 << p
            dut.e_inj_wr_acc_i.value = wr_acc
            dut.e_inj_rd_acc_i.value = rd_acc
            dut.e_inj_done_i.value = 0
            await Timer(1, unit="ps")
            wr_en = int(dut.e_inj_wr_o.value)
            rd_en = int(dut.e_inj_rd_o.value)
            self._check_enables(wr_en, rd_en, wr_acc, rd_acc)
            done = (wr_en & wr_acc) | (rd_en & rd_acc)
            dut.e_inj_done_i.value = done
            for p in range(PORTS):
                if wr_en & wr_acc & 1 << p:
                    self.taken.append(("wr", p, wr_acc))
                if rd_en & rd_acc & 1 << p:
                    self.taken.append(("rd", p, rd_acc))

    def _check_enables(self, wr_en, rd_en, wr_acc, rd_acc):
        if wr_en and rd_en:
            self.error(f"write enables 0b{wr_en:04b} and read enables 0b{rd_en:04b} together")
        for en, acc, kind in ((wr_en, wr_acc, "write"), (rd_en, rd_acc, "read")):
            if not en:
                continue
            # Pending: port p is enabled unless a lower-numbered port accesses in this cycle.
            want = 0
            for p in range(PORTS):
                if not acc & ((1 << p) - 1):
                    want |= 1 << p
            if en != want:
                self.error(f"{kind} enables 0b{en:04b} with accesses 0b{acc:04b}, expected "
                           f"0b{want:04b}")
            if bin(en & acc).count("1") > 1:
                self.error(f"{kind}: ports 0b{en & acc:04b} take one command in one cycle")

    async def wait_enabled(self, on_read):
        dut = self.dut
        for _ in range(ENABLE_WAIT_ECLK):
            await RisingEdge(dut.eclk_i)
            await ReadOnly()
            en = int((dut.e_inj_rd_o if on_read else dut.e_inj_wr_o).value)
            if en == (1 << PORTS) - 1:
                return True
        return False

    async def run_command(self, access_p, burst=None):
        """Arm one command; let it wait with no access, then offer accesses (a directed first
        access pattern `burst`, or random ones with probability access_p per port and kind)."""
        dut = self.dut
        rng = self.rng
        on_read = rng.random() < 0.5
        double = rng.random() < 0.5
        bit0 = rng.choice([rng.randrange(CODE_W), rng.randrange(CODE_W, 256)]
                          if rng.random() < 0.2 else [rng.randrange(CODE_W)])
        bit1 = rng.choice([bit0, rng.randrange(256), rng.randrange(CODE_W)])
        kind = "rd" if on_read else "wr"
        self.hold_off = True
        taken_before = len(self.taken)
        done_before = self.a_done
        await RisingEdge(dut.aclk_i)
        dut.a_inj_i.value = inj_word(1, on_read, double, bit0, bit1)
        what = (f"{kind} command bit0 {bit0} bit1 {bit1} double {int(double)}")
        if not await self.wait_enabled(on_read):
            self.error(f"{what}: the enables never rose on every port")
        other = int((dut.e_inj_wr_o if on_read else dut.e_inj_rd_o).value)
        if other:
            self.error(f"{what}: enables of the other kind 0b{other:04b}")
        mask = int((dut.e_inj_rmask_o if on_read else dut.e_inj_wmask_o).value)
        if mask != want_mask(double, bit0, bit1):
            self.error(f"{what}: mask 0x{mask:x}, expected 0x{want_mask(double, bit0, bit1):x}")
        await ClockCycles(dut.eclk_i, rng.randint(0, 6))
        if burst is not None:
            # One cycle in which the ports of `burst` make an access of the command's kind.
            self.burst = (kind, burst)
        else:
            self.access_p = access_p
            self.hold_off = False
        for _ in range(400):
            await RisingEdge(dut.eclk_i)
            if len(self.taken) > taken_before:
                break
        # Accesses go on after the taken one: none may take the command again.
        await ClockCycles(dut.eclk_i, 8)
        self.hold_off = True
        await ClockCycles(dut.aclk_i, DONE_WAIT_ACLK)
        got = self.taken[taken_before:]
        if len(got) != 1 or got[0][0] != kind:
            self.error(f"{what}: accesses taken {got}, expected one {kind} access")
        elif got[0][2] & ((1 << got[0][1]) - 1):
            self.error(f"{what}: port {got[0][1]} took the command while a lower-numbered "
                       f"port accessed (0b{got[0][2]:04b})")
        if burst is not None and got and got[0][1] != (burst & -burst).bit_length() - 1:
            self.error(f"{what}: port {got[0][1]} took the command of accesses 0b{burst:04b}")
        if self.a_done - done_before != 1:
            self.error(f"{what}: {self.a_done - done_before} done pulses in aclk, expected 1")
        for sig in (dut.e_inj_wr_o, dut.e_inj_rd_o):
            if int(sig.value):
                self.error(f"{what}: enables 0b{int(sig.value):04b} after the taken access")
        # The RAS unit's register clears ARM at the done pulse.
        await RisingEdge(dut.aclk_i)
        dut.a_inj_i.value = inj_word(0, on_read, double, bit0, bit1)
        await ClockCycles(dut.aclk_i, SETTLE_ACLK)

    async def run_disarm(self):
        """A command disarmed before any access: the enables fall, nothing is taken."""
        dut = self.dut
        self.hold_off = True
        taken_before = len(self.taken)
        done_before = self.a_done
        await RisingEdge(dut.aclk_i)
        dut.a_inj_i.value = inj_word(1, 0, 0, 3, 0)
        if not await self.wait_enabled(False):
            self.error("disarm case: the write enables never rose")
        await RisingEdge(dut.aclk_i)
        dut.a_inj_i.value = inj_word(0, 0, 0, 3, 0)
        for _ in range(ENABLE_WAIT_ECLK):
            await RisingEdge(dut.eclk_i)
            await ReadOnly()
            if not int(dut.e_inj_wr_o.value):
                break
        else:
            self.error("disarm case: the write enables stayed high after the disarm")
        await ClockCycles(dut.aclk_i, SETTLE_ACLK)
        if len(self.taken) != taken_before or self.a_done != done_before:
            self.error("disarm case: an access was taken or a done pulse came")


@cocotb.test(timeout_time=20, timeout_unit="ms")
async def ram_cdc_one_access(dut):
    tb = CdcTb(dut)
    await tb.start()
    # Directed: every pattern of two or more ports accessing in the first cycle.
    bursts = [b for b in range(1, 1 << PORTS) if bin(b).count("1") >= 2]
    for burst in bursts + [tb.rng.randrange(1, 1 << PORTS) for _ in range(20)]:
        await tb.run_command(0.0, burst=burst)
    await tb.run_disarm()
    # Random: sparse and dense accesses.
    for _ in range(COMMANDS):
        await tb.run_command(tb.rng.choice([0.02, 0.1, 0.5, 0.9]))
    await tb.run_disarm()
    dut._log.warning("ras_ram_cdc_tb: %d commands, %d errors", len(tb.taken), len(tb.errors))
    assert not tb.errors, f"{len(tb.errors)} errors, first: {tb.errors[0]}"


async def _report_monitor(dut, seen):
    """Counts, in aclk, the events by class and the drops given (seen: dict)."""
    while True:
        await RisingEdge(dut.aclk_i)
        await ReadOnly()
        if int(dut.a_ev_valid_o.value):
            cls = int(dut.a_ev_o.value) >> EV_CLS_LSB & 7
            seen[cls] = seen.get(cls, 0) + 1
        seen["drops"] = seen.get("drops", 0) + int(dut.a_drops_o.value)


@cocotb.test(timeout_time=20, timeout_unit="ms")
async def ram_cdc_drop_class(dut):
    """Reports on every port at rates above the crossing's one report per eclk cycle, with
    LOG_CORR 0 and then 1: each report is an event or a drop, and only the drops of logged
    classes are counted."""
    tb = CdcTb(dut)
    await tb.start()
    rng = tb.rng
    for log_corr in (0, 1, 0):
        await RisingEdge(dut.aclk_i)
        dut.a_log_corr_i.value = log_corr
        # The level crosses in 2 to 3 eclk cycles; reports start well after.
        await ClockCycles(dut.eclk_i, 10)
        seen = {}
        monitor = cocotb.start_soon(_report_monitor(dut, seen))
        made = {CLASS_CORR: 0, CLASS_UNCORR: 0}
        rate = rng.choice([0.3, 0.6, 0.9])
        for _ in range(REPORT_ECLK):
            await FallingEdge(dut.eclk_i)
            valid = uncorr = 0
            for p in range(PORTS):
                if rng.random() < rate:
                    valid |= 1 << p
                    if rng.random() < 0.5:
                        uncorr |= 1 << p
                        made[CLASS_UNCORR] += 1
                    else:
                        made[CLASS_CORR] += 1
            dut.e_err_valid_i.value = valid
            dut.e_err_uncorr_i.value = uncorr
            dut.e_err_scrub_i.value = rng.randrange(1 << PORTS)
            dut.e_err_addr_i.value = rng.getrandbits(PORTS * 6)
        await FallingEdge(dut.eclk_i)
        dut.e_err_valid_i.value = 0
        await ClockCycles(dut.aclk_i, DROP_SETTLE_ACLK)
        monitor.cancel()
        lost = {c: made[c] - seen.get(c, 0) for c in made}
        want = lost[CLASS_UNCORR] + (lost[CLASS_CORR] if log_corr else 0)
        what = (f"LOG_CORR {log_corr}, rate {rate}: reports made {made}, events "
                f"{ {c: seen.get(c, 0) for c in made} }, drops given {seen.get('drops', 0)}")
        dut._log.warning("ras_ram_cdc_tb: %s", what)
        if any(v < 0 for v in lost.values()) or set(seen) - {CLASS_CORR, CLASS_UNCORR, "drops"}:
            tb.error(f"{what}: events beyond the reports made, or of another class")
        if lost[CLASS_CORR] == 0 or lost[CLASS_UNCORR] == 0:
            tb.error(f"{what}: no report of a class was dropped, so the case shows nothing")
        if seen.get("drops", 0) != want:
            tb.error(f"{what}: expected {want} drops (the dropped UNCORR reports"
                     f"{' and CORR reports' if log_corr else ''})")
    assert not tb.errors, f"{len(tb.errors)} errors, first: {tb.errors[0]}"
