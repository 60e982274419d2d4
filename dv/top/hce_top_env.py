"""Top-level environment of hce_top: clocks, resets, AXI memory, CSR and key agents, the queue
model, the software driver and the scoreboards.

The configuration comes from the environment variable HCE_CONFIG (0 = Datacenter-RoT,
1 = Secure-boot, the hce_top Config parameter the simulation was built with) and is checked
against the port widths. Memory latency and backpressure are set per test.
"""

import logging
import os
import random
import warnings

import cocotb
from cocotb.triggers import FallingEdge, Timer
from pyuvm import uvm_env

import hce_queue_model as qm
import hce_seq_jobs
from hce_cpl_scoreboard import HceCplScoreboard
from hce_csr_agent import HceCsrAgent
from hce_digest_scoreboard import HceDigestScoreboard
from hce_job_gen import HceJobGen
from hce_key_agent import HceKeyAgent
from hce_sess_queue_model import HceSessQueueModel
from hce_sw_driver import HceSwDriver
from hce_tb_axi_read import HceTbAxiRead
from hce_tb_axi_write import HceTbAxiWrite
from hce_tb_bus import HceTbBus
from hce_tb_clock import HceClockCycles, HceTbClock
from hce_tb_memory import HceTbMemory
from hce_watchdog import HceWatchdog


def _pause_gen(rng, prob, max_run):
    """Pause pattern of one channel: with probability prob a stall of 1 to max_run cycles."""
    while True:
        if rng.random() < prob:
            for _ in range(rng.randint(1, max_run)):
                yield True
        else:
            yield False


class HceTopEnv(uvm_env):
    """Everything a top-level test needs around hce_top."""

    def build_phase(self):
        logging.getLogger("cocotb").setLevel(logging.WARNING)
        # cocotbext-axi still calls cocotb 1.x names that cocotb 2 marks deprecated.
        warnings.filterwarnings("ignore", category=DeprecationWarning)
        warnings.filterwarnings("ignore", category=FutureWarning)
        self.dut = cocotb.top
        self.cfg = qm.CONFIGS[int(os.environ.get("HCE_CONFIG", "0"))]
        seed = int(os.environ.get("HCE_SEED", "1")) * 7919 + sum(
            ord(c) for c in self.get_parent().get_type_name())
        self.rng = random.Random(seed)
        self.clk = self.dut.aclk_i
        self.mem = HceTbMemory(self.rng)
        self.cpl_sb = HceCplScoreboard("cpl_sb", self)
        self.digest_sb = HceDigestScoreboard("digest_sb", self)

    def connect_phase(self):
        dut = self.dut
        self._drive_idle_inputs()
        bus = HceTbBus.axi_manager(dut)
        self.rd = HceTbAxiRead(bus.read, self.clk, dut.arst_ni, self.mem, self.rng,
                               self.cfg.rd_outstanding)
        self.wr = HceTbAxiWrite(bus.write, self.clk, dut.arst_ni, self.mem, self.rng,
                                self.cfg.wr_outstanding)
        self.csr = HceCsrAgent(dut, self.clk, dut.arst_ni)
        self.key = HceKeyAgent(dut, self.clk)
        # OP_HASH, OP_MAC and the session parts are built; the key store is not, so no slot
        # ever holds a key.
        self.model = HceSessQueueModel(self.cfg, self.mem, self.mem.fault)
        self.cpl_sb.model = self.model
        self.digest_sb.mem = self.mem
        self.driver = HceSwDriver(self)
        self.gen = HceJobGen(self.mem, self.rng)
        # Chain and tree jobs (OP_CHAIN, OP_TREE) are predicted by the sequencer model.
        hce_seq_jobs.install(self)
        self.watchdog = HceWatchdog(self.clk, self.driver.outstanding_text)

    def _drive_idle_inputs(self):
        dut = self.dut
        dut.arst_ni.value = 0
        dut.erst_ni.value = 0
        dut.aclk_i.value = 0
        dut.eclk_i.value = 0
        for name in ("m_axi_awready_i", "m_axi_wready_i", "m_axi_bvalid_i", "m_axi_arready_i",
                     "m_axi_rvalid_i", "m_axi_bid_i", "m_axi_bresp_i", "m_axi_rid_i",
                     "m_axi_rdata_i", "m_axi_rresp_i", "m_axi_rlast_i", "s_axil_awvalid_i",
                     "s_axil_wvalid_i", "s_axil_bready_i", "s_axil_arvalid_i", "s_axil_rready_i",
                     "s_axil_awaddr_i", "s_axil_awprot_i", "s_axil_wdata_i", "s_axil_wstrb_i",
                     "s_axil_araddr_i", "s_axil_arprot_i"):
            getattr(dut, name).value = 0

    def check_ports(self):
        """The configuration named by HCE_CONFIG is the one the design was built with."""
        width = len(self.dut.m_axi_wdata_o)
        queues = len(self.dut.irq_cq_o)
        assert width == self.cfg.axi_data_w and queues == self.cfg.num_queues, (
            f"HCE_CONFIG names {self.cfg.name} ({self.cfg.axi_data_w}-bit AXI, "
            f"{self.cfg.num_queues} queues) but the design has {width}-bit AXI, {queues} queues")

    # ---- clocks and resets ------------------------------------------------------------------
    async def power_on(self, cycles=16):
        """Start the clocks with both resets low (every flop takes its reset value at the
        first clock edges even without a reset edge), then release the resets."""
        await Timer(1, unit="ns")
        HceTbClock.start(self.dut)
        self.check_ports()
        await self.reset(cycles)

    async def reset(self, cycles=16, eclk_first=True):
        """Assert both resets asynchronously, hold them, release them one after the other."""
        dut = self.dut
        await Timer(300, unit="ps")
        dut.arst_ni.value = 0
        dut.erst_ni.value = 0
        await HceClockCycles(self.clk, cycles)
        if eclk_first:
            await FallingEdge(dut.eclk_i)
            dut.erst_ni.value = 1
            await HceClockCycles(self.clk, 3)
            await FallingEdge(self.clk)
            dut.arst_ni.value = 1
        else:
            await FallingEdge(self.clk)
            dut.arst_ni.value = 1
            await HceClockCycles(dut.eclk_i, 3)
            await FallingEdge(dut.eclk_i)
            dut.erst_ni.value = 1
        await HceClockCycles(self.clk, 8)

    # ---- memory behaviour -------------------------------------------------------------------
    def set_latency(self, read=(0, 0), write=(0, 0), write_resp=(0, 0)):
        """Memory latencies in aclk cycles, each a (min, max) range drawn per burst.

        read: from the AR handshake to the burst's first R handshake. write: from the AW
        handshake to the B handshake, at least. write_resp: from the last W handshake to the B
        handshake, at least. With no backpressure (set_backpressure(0)) and the design ready,
        read=(N, N) returns the first beat exactly N cycles after the AR handshake and
        write_resp=(N, N) the write response exactly N cycles after the last W beat, with no
        other stall: the specification's "N-cycle memory".
        """
        self.rd.latency = read
        self.wr.latency = write
        self.wr.resp_latency = write_resp

    def set_backpressure(self, prob, max_run=1, **per_channel):
        """Random stalls on every AXI4 channel (0 = none): each cycle, with probability prob, a
        stall of 1 to max_run cycles. A stall is READY low on AR, AW and W and a valid gap on
        R and B. Keyword arguments ar, r, aw, w, b give one channel its own probability."""
        chans = {"ar": self.rd.ar_channel, "r": self.rd.r_channel, "aw": self.wr.aw_channel,
                 "w": self.wr.w_channel, "b": self.wr.b_channel}
        unknown = set(per_channel) - set(chans)
        assert not unknown, f"no AXI4 channel named {unknown}"
        for name, ch in chans.items():
            p = per_channel.get(name, prob)
            if p > 0:
                ch.set_pause_generator(_pause_gen(self.rng, p, max_run))
            else:
                ch.clear_pause_generator()
                # cocotbext-axi stops the generator without ending a stall that it was in.
                ch.pause = False

    # ---- errors -----------------------------------------------------------------------------
    def all_errors(self):
        return (self.rd.errors + self.wr.errors + self.csr.errors + self.mem.errors
                + self.driver.errors + self.cpl_sb.errors + self.digest_sb.errors)
