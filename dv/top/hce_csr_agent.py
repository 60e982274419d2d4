"""CSR agent: an AxiLiteMaster on hce_top's AXI4-Lite port with a small register layer.

Reads and writes are 32-bit; each call is one AXI4-Lite transaction (the register map's side
effects happen once per transaction). Every response must be OKAY, unmapped addresses included.
"""

from cocotbext.axi import AxiLiteMaster

from hce_tb_bus import HceTbBus
from hce_tb_regs import HceRegs


class HceCsrAgent:
    """Register access for the tests and the software driver."""

    def __init__(self, dut, clock, reset):
        self.master = AxiLiteMaster(HceTbBus.axil_subordinate(dut), clock, reset,
                                    reset_active_level=False)
        self.errors = []

    async def write(self, addr, value):
        resp = await self.master.write(addr, int(value & 0xFFFFFFFF).to_bytes(4, "little"))
        if resp is None:
            return  # flushed by a reset that the test applied
        if int(resp.resp) != 0:
            self.errors.append(f"CSR write 0x{addr:03x} = 0x{value:08x}: response {resp.resp}")

    async def read(self, addr):
        resp = await self.master.read(addr, 4)
        if resp is None:
            self.errors.append(f"CSR read 0x{addr:03x}: cut by a reset")
            return 0
        if int(resp.resp) != 0:
            self.errors.append(f"CSR read 0x{addr:03x}: response {resp.resp}")
        return int.from_bytes(resp.data, "little")

    async def qwrite(self, queue, reg, value):
        await self.write(HceRegs.q(queue, reg), value)

    async def qread(self, queue, reg):
        return await self.read(HceRegs.q(queue, reg))
