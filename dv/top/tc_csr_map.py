"""Register map: identification, capabilities, reset values, read/write fields, interrupts.

VERSION reads 1.0.0; CAP_CONFIG and CAP_SIZES give the configuration the design was built
with; CAP_ALGS has a bit for every mode_e value; every queue register reads 0 out of reset; the
read/write fields read back what was written; RESTART and ABORT read 0; unmapped and reserved
addresses answer OKAY, read 0 and ignore writes; IRQ_TEST sets IRQ_STATUS bits, the interrupt
outputs follow IRQ_STATUS & IRQ_ENABLE, and writing 1 clears a bit.
"""

from cocotb.triggers import ClockCycles

import hce_queue_model as qm
from hce_test_base import HceBaseTest
from hce_tb_regs import HceRegs as R

MODE_BITS = sum(1 << m for m in qm.VALID_MODES)


class HceCsrMapTest(HceBaseTest):
    """CSR block behaviour over AXI4-Lite."""

    max_cycles = 60_000

    def _expect(self, what, got, exp):
        if got != exp:
            self.env.driver.errors.append(f"{self.get_type_name()}: {what} 0x{got:08x}, "
                                          f"expected 0x{exp:08x}")

    async def body(self):
        env = self.env
        cfg = env.cfg
        csr = env.csr
        self._expect("VERSION", await csr.read(R.VERSION), R.VERSION_VALUE)
        cap = (cfg.num_cores | cfg.num_queues << 4 | cfg.num_ctx << 8 | cfg.num_keys << 15
               | (cfg.axi_data_w // 8) << 20)
        self._expect("CAP_CONFIG", await csr.read(R.CAP_CONFIG), cap)
        sizes = cfg.rd_outstanding | cfg.wr_outstanding << 8 | cfg.tree_stack_depth << 16
        self._expect("CAP_SIZES", await csr.read(R.CAP_SIZES), sizes)
        self._expect("CAP_ALGS modes [19:0]", (await csr.read(R.CAP_ALGS)) & 0xFFFFF,
                     MODE_BITS)
        self._expect("CTRL out of reset", await csr.read(R.CTRL), 0)
        self._expect("STATUS out of reset", await csr.read(R.STATUS), R.STATUS_IDLE)
        self._expect("IRQ_STATUS out of reset", await csr.read(R.IRQ_STATUS), 0)
        self._expect("IRQ_ENABLE out of reset", await csr.read(R.IRQ_ENABLE), 0)
        for q in range(cfg.num_queues):
            for reg in range(0, 0x2C, 4):
                self._expect(f"q{q}+0x{reg:02x} out of reset", await csr.qread(q, reg), 0)
        # Read/write fields.
        for q in range(cfg.num_queues):
            values = {R.SQ_BASE_LO: 0x1234_5640 + 0x40 * q, R.SQ_BASE_HI: 0x89AB_CDEF - q,
                      R.CQ_BASE_LO: 0x0FED_CBA0 + 0x10 * q, R.CQ_BASE_HI: 0x7654_3210 + q,
                      R.SIZE: R.size_value(1 + q, 15 - q), R.CQ_HEAD: 1}
            for reg, value in values.items():
                await csr.qwrite(q, reg, value)
            await csr.qwrite(q, R.SQ_HEAD, 1)
            for reg, value in values.items():
                self._expect(f"q{q}+0x{reg:02x} read back", await csr.qread(q, reg), value)
            self._expect(f"q{q} SQ_HEAD (written while disabled)",
                         await csr.qread(q, R.SQ_HEAD), 1)
            await csr.qwrite(q, R.SQ_HEAD, 0)
            await csr.qwrite(q, R.CQ_HEAD, 0)
            await csr.qwrite(q, R.QCTRL, R.QCTRL_HALT_ON_ERR | R.QCTRL_RESTART | 0x5A00)
            self._expect(f"q{q} QCTRL (RESTART reads 0)", await csr.qread(q, R.QCTRL),
                         R.QCTRL_HALT_ON_ERR | 0x5A00)
            await csr.qwrite(q, R.QCTRL, 0)
        await csr.write(R.CTRL, R.CTRL_ABORT)
        self._expect("CTRL (ABORT self-clearing)", await csr.read(R.CTRL), 0)
        # Unmapped and reserved space: OKAY (checked by the agent), reads 0, writes ignored.
        unmapped = [0x018, 0x02C, 0x0FC, 0x3FC, R.q(cfg.num_queues - 1, 0x2C),
                    R.q(cfg.num_queues - 1, 0x3C), 0xFFC]
        if cfg.num_queues < 8:
            unmapped.append(R.q(cfg.num_queues, R.SQ_BASE_LO))
        for addr in unmapped:
            await csr.write(addr, 0xFFFF_FFFF)
            self._expect(f"unmapped 0x{addr:03x}", await csr.read(addr), 0)
        # Interrupts: IRQ_TEST, enable masking, W1C.
        all_bits = ((1 << cfg.num_queues) - 1) | R.IRQ_ERR
        qmask = (1 << cfg.num_queues) - 1
        for enable in (0, all_bits, 0x1 | R.IRQ_ERR):
            await csr.write(R.IRQ_ENABLE, enable)
            await csr.write(R.IRQ_TEST, all_bits)
            await ClockCycles(env.clk, 4)
            self._expect("IRQ_STATUS after IRQ_TEST", await csr.read(R.IRQ_STATUS), all_bits)
            self._expect("irq_cq_o", int(env.dut.irq_cq_o.value), enable & qmask)
            self._expect("irq_err_o", int(env.dut.irq_err_o.value), int(bool(enable & R.IRQ_ERR)))
            await csr.write(R.IRQ_STATUS, 0x1)
            self._expect("IRQ_STATUS after W1C of bit 0", await csr.read(R.IRQ_STATUS),
                         all_bits & ~0x1)
            await csr.write(R.IRQ_STATUS, all_bits)
            await ClockCycles(env.clk, 4)
            self._expect("IRQ_STATUS after W1C", await csr.read(R.IRQ_STATUS), 0)
            self._expect("irq_cq_o after W1C", int(env.dut.irq_cq_o.value), 0)
        self._expect("IRQ_ENABLE read back", await csr.read(R.IRQ_ENABLE), 0x1 | R.IRQ_ERR)
        self.report(f"{self.get_type_name()} ({cfg.name}): register map checked")
