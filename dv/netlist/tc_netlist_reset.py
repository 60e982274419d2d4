"""Synthesized netlist, started from X: hce_top leaves reset with every control output known.

Icarus starts every flop, every RAM macro word and every net X. The environment's power-on
holds both reset ports low for 16 aclk cycles (13 eclk cycles) with both clocks running, then
releases erst_ni and, 3 aclk cycles later, arst_ni (the block synchronizes both, as the
integration guide's "Clocks and resets" describes). From the first aclk falling edge after
both ports are high to the end of the test, every control output must be 0 or 1 at every aclk
falling edge, and the fields that a valid qualifies must be known whenever it is high:

* control (always known): AXI4 awvalid, wvalid, bready, arvalid, rready; AXI4-Lite awready,
  wready, bvalid, arready, rvalid; key_ready_o, key_done_o; irq_cq_o, irq_err_o.
* qualified: every AW and AR field while its valid is high; wstrb and wlast while wvalid is
  high, and the bytes of wdata whose strobe is 1; bresp while bvalid; rdata and rresp while
  rvalid; key_done_code_o and key_done_slot_o while key_done_o.

A data output may be X while its valid is low. The first sighting of each failing output is an
error of the test (with its aclk cycle); the body itself only waits, so this test is the check
of reset from X alone. HceNetlistSha256Test keeps the same check through a job.
"""

import cocotb
from cocotb.triggers import FallingEdge, RisingEdge

from hce_tb_clock import HceClockCycles, HceTbClock
from hce_test_base import HceBaseTest

CONTROL = ("m_axi_awvalid_o", "m_axi_wvalid_o", "m_axi_bready_o", "m_axi_arvalid_o",
           "m_axi_rready_o", "s_axil_awready_o", "s_axil_wready_o", "s_axil_bvalid_o",
           "s_axil_arready_o", "s_axil_rvalid_o", "key_ready_o", "key_done_o", "irq_cq_o",
           "irq_err_o")
_AX = ("id", "addr", "len", "size", "burst", "lock", "cache", "prot", "qos", "region")
# valid -> the outputs it qualifies (wdata apart: only its strobed bytes).
QUALIFIED = {
    "m_axi_awvalid_o": tuple(f"m_axi_aw{f}_o" for f in _AX),
    "m_axi_arvalid_o": tuple(f"m_axi_ar{f}_o" for f in _AX),
    "m_axi_wvalid_o": ("m_axi_wstrb_o", "m_axi_wlast_o"),
    "s_axil_bvalid_o": ("s_axil_bresp_o",),
    "s_axil_rvalid_o": ("s_axil_rdata_o", "s_axil_rresp_o"),
    "key_done_o": ("key_done_code_o", "key_done_slot_o"),
}


class HceNetlistResetTest(HceBaseTest):
    """Control outputs known from the release of both resets on (the body only waits)."""

    max_cycles = 2_000
    wait_cycles = 400  # aclk cycles after reset: the key store's zero fill and more

    async def run_phase(self):
        self.x_seen = {}
        self.x_checked = 0
        cocotb.start_soon(self._watch_known())
        await super().run_phase()
        if self.x_checked == 0:
            self.failures.append(f"{self.get_type_name()}: no output sampled after reset")
        for name, (cycle, text) in sorted(self.x_seen.items(), key=lambda kv: kv[1][0]):
            self.failures.append(f"{self.get_type_name()}: {name} unknown at aclk cycle "
                                 f"{cycle}: {text}")
        self.report(f"{self.get_type_name()}: {len(CONTROL)} control outputs and their "
                    f"qualified fields checked on {self.x_checked} aclk cycles after reset, "
                    f"{len(self.x_seen)} unknown")

    def _unknown(self, name, value):
        if not value.is_resolvable and name not in self.x_seen:
            self.x_seen[name] = (HceTbClock.cycle(), str(value))
            # Printed at once: a bus model that meets the X at the next edge ends the test.
            self.report(f"{self.get_type_name()}: X on {name} at aclk cycle "
                        f"{HceTbClock.cycle()}: {value}")

    async def _watch_known(self):
        dut = self.env.dut
        while not (dut.arst_ni.value.is_resolvable and int(dut.arst_ni.value) == 1
                   and dut.erst_ni.value.is_resolvable and int(dut.erst_ni.value) == 1):
            await RisingEdge(dut.aclk_i)
        edge = FallingEdge(dut.aclk_i)
        while True:
            await edge
            self.x_checked += 1
            for name in CONTROL:
                self._unknown(name, getattr(dut, name).value)
            for valid, fields in QUALIFIED.items():
                v = getattr(dut, valid).value
                if v.is_resolvable and int(v) & 1:
                    for name in fields:
                        self._unknown(name, getattr(dut, name).value)
            self._check_wdata(dut)

    def _check_wdata(self, dut):
        valid = dut.m_axi_wvalid_o.value
        strb = dut.m_axi_wstrb_o.value
        if not (valid.is_resolvable and int(valid) and strb.is_resolvable):
            return
        data = str(dut.m_axi_wdata_o.value)  # MSB first
        lanes = len(strb)
        for lane in range(lanes):
            if int(strb) >> lane & 1:
                byte = data[len(data) - 8 * (lane + 1):len(data) - 8 * lane]
                if any(c not in "01" for c in byte):
                    self._unknown("m_axi_wdata_o", dut.m_axi_wdata_o.value)
                    return

    async def body(self):
        await HceClockCycles(self.env.clk, self.wait_cycles)
