"""CSR agent: an AxiLiteMaster on hce_top's AXI4-Lite port with a small register layer.

Reads and writes are 32-bit; each call is one AXI4-Lite transaction (the register map's side
effects happen once per transaction). The driver's accesses are privileged and secure
(AxPROT = 0b000 | PRIVILEGED), as the CSR periphery specification's access rules require for
configuration; each must answer OKAY. raw_write() and raw_read() take any AxPROT and return the
response for the tests of refused accesses (SLVERR).
"""

from cocotbext.axi import AxiLiteMaster
from cocotbext.axi.constants import AxiProt

from hce_tb_bus import HceTbBus
from hce_tb_regs import HceRegs

# Privileged, secure, data access.
PROT_DRIVER = AxiProt.PRIVILEGED


class HceCsrAgent:
    """Register access for the tests and the software driver."""

    def __init__(self, dut, clock, reset):
        self.master = AxiLiteMaster(HceTbBus.axil_subordinate(dut), clock, reset,
                                    reset_active_level=False)
        self.errors = []

    async def write(self, addr, value):
        resp = await self.master.write(addr, int(value & 0xFFFFFFFF).to_bytes(4, "little"),
                                       prot=PROT_DRIVER)
        if resp is None:
            return  # flushed by a reset that the test applied
        if int(resp.resp) != 0:
            self.errors.append(f"CSR write 0x{addr:03x} = 0x{value:08x}: response {resp.resp}")

    async def read(self, addr):
        resp = await self.master.read(addr, 4, prot=PROT_DRIVER)
        if resp is None:
            self.errors.append(f"CSR read 0x{addr:03x}: cut by a reset")
            return 0
        if int(resp.resp) != 0:
            self.errors.append(f"CSR read 0x{addr:03x}: response {resp.resp}")
        return int.from_bytes(resp.data, "little")

    async def raw_write(self, addr, value, prot=PROT_DRIVER, strb_bytes=None):
        """One write with the given AxPROT; returns the BRESP value."""
        data = int(value & 0xFFFFFFFF).to_bytes(4, "little")
        if strb_bytes is not None:
            data = data[:strb_bytes]
        resp = await self.master.write(addr, data, prot=AxiProt(prot))
        return int(resp.resp)

    async def raw_read(self, addr, prot=PROT_DRIVER):
        """One read with the given AxPROT; returns (data, RRESP value)."""
        resp = await self.master.read(addr, 4, prot=AxiProt(prot))
        return int.from_bytes(resp.data, "little"), int(resp.resp)

    async def qwrite(self, queue, reg, value):
        await self.write(HceRegs.q(queue, reg), value)

    async def qread(self, queue, reg):
        return await self.read(HceRegs.q(queue, reg))
