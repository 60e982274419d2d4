"""Environment of the engine testbench: agents, scoreboard, clock, reset and the cycle loop.

One coroutine runs the whole testbench cycle by cycle: after each rising edge of clk_i it
lets every agent see the handshakes of that edge (the values just before the edge) and drive
the next cycle's inputs. One trigger a cycle keeps the Python cost per cycle small. The
environment also owns the control inputs: reset, abort_i, key_zeroize_i and the parity
injection.
"""

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, RisingEdge, Timer
from pyuvm import uvm_env, uvm_sequencer

from model import hce_hash_model as hm
from eng_cfg import EngCfg
from eng_dat_driver import EngDatDriver
from eng_job_driver import EngJobDriver
from eng_key_responder import EngKeyResponder
from eng_out_monitor import EngOutMonitor
from eng_scoreboard import RAS_SRC_BANK, EngScoreboard
from eng_sts_monitor import EngStsMonitor
from eng_sig import reader
from eng_types import EBEAT_W

ECLK_PERIOD_PS = 2500  # eclk, 400 MHz
# CoreIndex the simulations build hce_engine with (dv/engine/test_engine.py); not 0, so that
# a status that ignores it shows.
CORE_INDEX = 2
ABORT_ALL_LANES = 0b11  # abort_i has one bit per job lane


class EngEnv(uvm_env):

    def build_phase(self):
        self.cfg = EngCfg()
        self.seqr = uvm_sequencer("seqr", self)
        self.job_drv = EngJobDriver("job_drv", self)
        self.dat_drv = [EngDatDriver(f"dat_drv{lane}", self) for lane in range(2)]
        self.key_rsp = EngKeyResponder("key_rsp", self)
        self.out_mon = EngOutMonitor("out_mon", self)
        self.sts_mon = EngStsMonitor("sts_mon", self)
        self.sb = EngScoreboard("sb", self)
        self.sb.core = CORE_INDEX
        self.cycle = 0
        self.in_reset = True
        self.dat_valid = None
        self.dat_word = None
        self.ras_errors = 0
        self.hangs = 0
        self.parity_injections = 0
        self.dut = cocotb.top

    def connect_phase(self):
        self.job_drv.seq_item_port.connect(self.seqr.seq_item_export)
        self.job_drv.ap.connect(self.sb.job_export)
        self.out_mon.ap.connect(self.sb.out_export)
        self.sts_mon.ap.connect(self.sb.sts_export)
        self.job_drv.dat_drivers = self.dat_drv
        self.job_drv.key_responder = self.key_rsp

    def start_agents(self):
        """Hand the DUT and the configuration to every agent (after the test set cfg)."""
        dut = self.dut
        self.job_drv.start(dut, self.cfg)
        for lane, drv in enumerate(self.dat_drv):
            drv.start(dut, self.cfg, lane)
        self.key_rsp.start(dut, self.cfg)
        self.out_mon.start(dut, self.cfg)
        self.sts_mon.start(dut, self.cfg)
        self.sb.core = CORE_INDEX

    async def start(self):
        """Drive every input to its idle value, start eclk and the cycle loop, then reset."""
        dut = self.dut
        self.start_agents()
        for sig in (dut.job_valid_i, dut.dat_valid_i, dut.key_req_ready_i, dut.key_rsp_valid_i,
                    dut.key_zeroize_i, dut.out_ready_i, dut.sts_ready_i, dut.abort_i,
                    dut.ras_inj_valid_i, dut.ras_inj_lane_i, dut.job_i, dut.dat_i,
                    dut.key_rsp_i):
            sig.value = 0
        # The squeeze unit's zeroize notice from the key store (not modelled here: idle).
        dut.key_zero_sqz_i.value = 0
        dut.key_zero_id_i.value = 0
        # Queue aborts (one bit per queue) come from the dispatcher; this testbench sends none.
        dut.qabort_i.value = 0
        # The context store's ports stay idle: no session part is sent here (the context store
        # and its sessions are tested in dv/ctx and at the top level).
        for sig in (dut.ctx_core_valid_i, dut.ctx_core_word_i, dut.ctx_rd_idx_i,
                    dut.ctx_zeroize_i, dut.par_inj_i, dut.ctx_req_ready_i, dut.ctx_rsp_valid_i,
                    dut.ctx_rsp_i, dut.ctx_ecc_i, dut.ctx_part_valid_i, dut.ctx_part_i):
            sig.value = 0
        # The node stack's RAS ports stay idle: no injection and no scrub request here (the
        # stack's injection is tested at the top level).
        for sig in (dut.ras_stk_inj_wr_i, dut.ras_stk_inj_wmask_i, dut.ras_stk_inj_rd_i,
                    dut.ras_stk_inj_rmask_i, dut.ras_stk_scrub_valid_i, dut.ras_stk_scrub_addr_i):
            sig.value = 0
        dut.rst_ni.value = 0
        dut.clk_i.value = 0
        # The inputs start from random values: let the idle values and the reset settle
        # before the first clock edge, or the port checker sees random beats out of reset.
        await Timer(ECLK_PERIOD_PS, unit="ps")
        Clock(dut.clk_i, ECLK_PERIOD_PS, unit="ps").start()
        cocotb.start_soon(self._cycle_loop())
        cocotb.start_soon(self._ras_watch())
        await self.reset_dut(8)

    def _reset_agents(self):
        self.job_drv.reset_state()
        for drv in self.dat_drv:
            drv.reset_state()
        self.key_rsp.reset_state()
        self.out_mon.reset_state()
        self.sts_mon.reset_state()
        self.dat_valid = None
        self.dat_word = None
        self.dut.dat_valid_i.value = 0
        self.dut.abort_i.value = 0
        self.dut.key_zeroize_i.value = 0

    async def reset_dut(self, cycles=8):
        """Assert rst_ni for `cycles` cycles; everything in flight is dropped."""
        self.in_reset = True
        self.dut.rst_ni.value = 0
        self._reset_agents()
        self.sb.flush()
        await ClockCycles(self.dut.clk_i, cycles)
        self.dut.rst_ni.value = 1
        await RisingEdge(self.dut.clk_i)
        self.in_reset = False

    async def abort(self):
        """Pulse both bits of abort_i (one per job lane) for one cycle: every job lane in
        flight must end with ST_ABORTED, with no output, or, for the lane whose output is
        open, with that output closed and zero after the abort (EngScoreboard.expect_cut)."""
        pkt = self.out_mon.packet
        cut = self.sb.output_entry(pkt.lane) if pkt is not None else None
        self.sb.expect_status([e for e in self.sb.pending() if e is not cut], hm.ST_ABORTED)
        if cut is not None:
            self.sb.expect_cut(cut, len(pkt.data))
        self.key_rsp.abort()
        self.dut.abort_i.value = ABORT_ALL_LANES
        await RisingEdge(self.dut.clk_i)
        self.dut.abort_i.value = 0

    async def inject_parity(self, lane, entries):
        """Pulse ras_inj_valid_i for one cycle with lane `lane`: the job lanes in `entries`
        (the job in the core) must end with ST_STATE_PARITY and no output, and
        ras_parity_err_o must pulse."""
        self.sb.expect_status(entries, hm.ST_STATE_PARITY, RAS_SRC_BANK)
        self.parity_injections += 1
        self.dut.ras_inj_lane_i.value = lane
        self.dut.ras_inj_valid_i.value = 1
        await RisingEdge(self.dut.clk_i)
        self.dut.ras_inj_valid_i.value = 0

    async def inject_reg_parity(self, group, kind, word0, word1, bit_idx, entries,
                                limit=20000):
        """Arm par_inj_i (hce_pkg::par_inj_t) with the given fields until par_done_o pulses
        (at most `limit` cycles), then disarm: the job lanes in `entries` must end with
        ST_STATE_PARITY and no output. Returns whether the injection was applied."""
        self.sb.expect_status(entries, hm.ST_STATE_PARITY, RAS_SRC_BANK + group)
        self.parity_injections += 1
        dut = self.dut
        # par_inj_t: armed[21], group[20:18], kind[17:16], word0[15:11], word1[10:6], bit[5:0]
        dut.par_inj_i.value = ((1 << 21) | (group << 18) | (kind << 16) | (word0 << 11) |
                               (word1 << 6) | bit_idx)
        done = False
        for _ in range(limit):
            await RisingEdge(dut.clk_i)
            if int(dut.par_done_o.value):
                done = True
                break
        dut.par_inj_i.value = 0
        if not done:
            self.sb.error(f"parity injection group {group} word {word0}: not applied in "
                          f"{limit} cycles")
        return done

    async def zeroize(self, entries, status):
        """Pulse key_zeroize_i for one cycle; `entries` must end with `status`, no output."""
        self.sb.expect_status(entries, status)
        self.dut.key_zeroize_i.value = 1
        await RisingEdge(self.dut.clk_i)
        self.dut.key_zeroize_i.value = 0

    def busy(self):
        return (self.job_drv.busy() or any(d.busy() for d in self.dat_drv)
                or bool(self.sb.pending()) or self.key_rsp.busy())

    async def _cycle_loop(self):
        dut = self.dut
        edge = RisingEdge(dut.clk_i)
        dat = self.dat_drv
        dat_ready = reader(dut.dat_ready_o)
        while True:
            await edge
            self.cycle += 1
            if self.in_reset:
                continue
            cycle = self.cycle
            ready_bits = dat_ready() if (dat[0].valid or dat[1].valid) else 0
            self.job_drv.tick(cycle)
            dat[0].tick(cycle, ready_bits)
            dat[1].tick(cycle, ready_bits)
            self.key_rsp.tick(cycle)
            self.out_mon.tick(cycle)
            self.sts_mon.tick(cycle)
            valid = dat[0].valid | (dat[1].valid << 1)
            if valid != self.dat_valid:
                dut.dat_valid_i.value = valid
                self.dat_valid = valid
            if valid:
                word = (dat[1].beat << EBEAT_W) | dat[0].beat
                if word != self.dat_word:
                    dut.dat_i.value = word
                    self.dat_word = word

    async def _ras_watch(self):
        """Count ras_parity_err_o pulses; it wakes only when the signal rises."""
        while True:
            await RisingEdge(self.dut.ras_parity_err_o)
            if not self.in_reset:
                self.ras_errors += 1

    async def wait_cycles(self, n):
        await ClockCycles(self.dut.clk_i, n)

    async def wait_until(self, pred, max_cycles, what):
        """Wait, checking every cycle, until pred() is true; an error after max_cycles."""
        edge = RisingEdge(self.dut.clk_i)
        for _ in range(max_cycles):
            if pred():
                return True
            await edge
        self.sb.error(f"cycle {self.cycle}: timed out after {max_cycles} cycles waiting for "
                      f"{what}")
        return False

    async def drain(self, max_cycles=None, idle_within=64):
        """Wait until every job lane has its status and every input beat was taken, then
        check that idle_o rises within `idle_within` cycles.

        A hang is an error; the engine is then reset (the lost job lanes are forgotten) so
        that the rest of the test still runs and shows whether other cases pass. Returns
        False after a hang."""
        max_cycles = max_cycles or self.cfg.drain_timeout
        start = self.cycle
        edge = RisingEdge(self.dut.clk_i)
        progress = None
        while self.busy():
            # The time-out counts from the last handshake on any port, not from the start:
            # a long batch of jobs is not a hang.
            now = (self.job_drv.accepted, self.dat_drv[0].beats_sent,
                   self.dat_drv[1].beats_sent, self.out_mon.beats, self.sts_mon.count,
                   self.key_rsp.requests)
            if now != progress:
                progress = now
                start = self.cycle
            if self.cycle - start > max_cycles:
                pend = self.sb.pending()
                first = pend[0].describe() if pend else "none"
                self.sb.error(f"cycle {self.cycle}: hang: no handshake for {max_cycles} cycles, "
                              f"{len(pend)} job lanes without status (oldest: {first}); data "
                              f"beats left "
                              f"{[len(d.beats) for d in self.dat_drv]}, headers left "
                              f"{len(self.job_drv.queue)}, idle_o {self.dut.idle_o.value}")
                self.hangs += 1
                await self.reset_dut(8)
                return False
            await ClockCycles(self.dut.clk_i, 16)
        idle = reader(self.dut.idle_o)
        seen = False
        for _ in range(idle_within):
            if idle():
                seen = True
                break
            await edge
        if not seen:
            self.sb.error(f"cycle {self.cycle}: idle_o low {idle_within} cycles after the last "
                          f"status")
        return True
