"""Register map of the design against the SystemRDL source (read with systemrdl-compiler).

Every register of rtl/csr/hce_regs.rdl is read out of reset and compared with the source's
reset values; the capability fields take the configuration's values in Secure-boot (the
source gives Datacenter-RoT's, and in Datacenter-RoT they must agree with the configuration
table of the architecture specification). Queue blocks and interrupt bits of absent queues read
0 and answer SLVERR. Every software-writable field reads back two patterns (all ones and a
random word), bits outside the fields read 0, writes to read-only registers answer SLVERR and
change nothing, single-pulse fields (ABORT, RESTART) and the write-only IRQ_TEST read 0, SQ_HEAD
ignores writes while its queue is enabled, byte strobes are honoured per byte, and every address
of the 4 KiB window the source does not map answers SLVERR to reads (data 0) and writes (CSR
periphery specification, "Responses"). The key range and CFG_LOCK have side effects that last
until reset (a key command, a lock) and are left to the key store tests (tc_key_admin.py) and
the access test (tc_csr_access.py); here they are read out of reset only. The counters of
absent queues and cores answer SLVERR like an absent queue block.
IRQ_TEST sets IRQ_STATUS bits, the interrupt outputs follow IRQ_STATUS & IRQ_ENABLE, and
writing 1 clears a bit. The global CTRL.ENABLE stays 0 while the queue registers hold test
patterns, so no descriptor is fetched (a fetch would show as a stray access in the memory
model).
"""

import re

from cocotb.triggers import ClockCycles

from hce_csr_agent import PROT_DRIVER
from hce_rdl_map import HceRdlMap
from hce_test_base import HceBaseTest
from hce_tb_regs import HceRegs as R

WINDOW_BYTES = 0x1000
# The RAS range (injection registers that arm, a running time base, counters) has its own
# register test (tc_ras_regs.py); here its registers are left out of the reset and
# read-write checks, and its unmapped offsets are still checked to read 0.
RAS_RANGE = range(0x100, 0x200)


class HceCsrMapTest(HceBaseTest):
    """CSR block behaviour over AXI4-Lite, against the SystemRDL source."""

    max_cycles = 38_000

    def _expect(self, what, got, exp):
        if got != exp:
            self.env.driver.errors.append(f"{self.get_type_name()}: {what} 0x{got:08x}, "
                                          f"expected 0x{exp:08x}")

    def _config_fields(self):
        """Capability fields that depend on the configuration the design was built with."""
        cfg = self.env.cfg
        return {("CAP_CONFIG", "CORES"): cfg.num_cores,
                ("CAP_CONFIG", "QUEUES"): cfg.num_queues,
                ("CAP_CONFIG", "CONTEXTS"): cfg.num_ctx,
                ("CAP_CONFIG", "KEYS"): cfg.num_keys,
                ("CAP_CONFIG", "DATA_BYTES"): cfg.axi_bytes,
                ("CAP_SIZES", "RD_OUTSTANDING"): cfg.rd_outstanding,
                ("CAP_SIZES", "WR_OUTSTANDING"): cfg.wr_outstanding,
                ("CAP_SIZES", "TREE_STACK"): cfg.tree_stack_depth}

    def _present_mask(self, reg):
        """Bits of reg that exist in this configuration (interrupt bits of absent queues and
        the blocks of absent queues do not)."""
        nq = self.env.cfg.num_queues
        if reg.queue is not None and reg.queue >= nq:
            return 0
        mask = 0xFFFF_FFFF
        if reg.name in ("IRQ_STATUS", "IRQ_ENABLE", "IRQ_TEST"):
            mask &= ~(0xFF & ~((1 << nq) - 1))
        if reg.name == "STATUS":
            mask &= ~((0xFF & ~((1 << nq) - 1)) << R.STATUS_HALTED_LSB)
        return mask

    def _reset_value(self, reg):
        value = reg.reset_value()
        for (rname, fname), cfg_value in self._config_fields().items():
            if reg.name == rname and reg.queue is None:
                f = reg.field(fname)
                value = (value & ~f.mask) | (cfg_value << f.lsb)
        return value & self._present_mask(reg)

    def _check_source_config(self):
        """In Datacenter-RoT the source's capability resets are the configuration's."""
        if self.env.cfg.sel != 0:
            return
        for (rname, fname), cfg_value in self._config_fields().items():
            src = self.rdl.reg(rname).field(fname).reset
            if src != cfg_value:
                self.env.driver.errors.append(
                    f"{self.get_type_name()}: SystemRDL {rname}.{fname} reset {src}, the "
                    f"Datacenter-RoT configuration has {cfg_value}")

    def _absent(self, reg):
        """A register of an absent queue: its queue block, or its JOBS counter; or the BUSY
        counter of an absent core."""
        cfg = self.env.cfg
        match = re.match(r"PERF_(JOBS|BUSY)\[(\d+)\]", reg.path)
        if match:
            limit = cfg.num_queues if match.group(1) == "JOBS" else cfg.num_cores
            return int(match.group(2)) >= limit
        return reg.queue is not None and reg.queue >= cfg.num_queues

    @staticmethod
    def _lasting(reg):
        """Registers whose writes last until reset (the key range, CFG_LOCK) or that every
        refused access of this test changes (ERR_CAUSE, ERR_CAUSE_EN, ERR_ADDR)."""
        return 0x200 <= reg.addr < 0x300 or reg.name in ("CFG_LOCK", "ERR_CAUSE",
                                                          "ERR_CAUSE_EN", "ERR_ADDR")

    async def _check_refused(self, what, addr, value=0xFFFF_FFFF):
        """A write that must answer SLVERR and change nothing."""
        csr = self.env.csr
        data, resp = await csr.raw_read(addr)
        before = data if resp == 0 else 0
        self._expect(f"{what} write response", await csr.raw_write(addr, value), 2)
        data, resp = await csr.raw_read(addr)
        self._expect(f"{what} after a refused write", data if resp == 0 else 0, before)

    async def _check_resets(self):
        csr = self.env.csr
        for reg in self.rdl.regs:
            if reg.addr in RAS_RANGE:
                continue
            if self._absent(reg):
                data, resp = await csr.raw_read(reg.addr)
                self._expect(f"{reg.path} (absent queue) read response", resp, 2)
                self._expect(f"{reg.path} (absent queue) read data", data, 0)
                continue
            self._expect(f"{reg.path} (0x{reg.addr:03x}) out of reset", await csr.read(reg.addr),
                         self._reset_value(reg))

    async def _check_rw(self, reg, extra_ok=()):
        """Two patterns into reg; the plain read/write fields read them back."""
        csr = self.env.csr
        present = self._present_mask(reg)
        rw_mask = sum(f.mask for f in reg.fields if f.plain_rw) & present
        keep = self._reset_value(reg) & ~rw_mask
        for pattern in (0xFFFF_FFFF, self.env.rng.getrandbits(32)):
            await csr.write(reg.addr, pattern)
            self._expect(f"{reg.path} after writing 0x{pattern:08x}", await csr.read(reg.addr),
                         (pattern & rw_mask) | keep)
        await csr.write(reg.addr, 0)
        self._expect(f"{reg.path} after writing 0", await csr.read(reg.addr), keep)

    async def _check_w1c(self, reg):
        """A register whose only writable fields are write-1-to-clear (QERR): a write of all
        ones answers OKAY, clears those fields and sets nothing."""
        csr = self.env.csr
        w1c = sum(f.mask for f in reg.fields if f.w1c)
        before = await csr.read(reg.addr)
        self._expect(f"{reg.path} write response", await csr.raw_write(reg.addr, 0xFFFF_FFFF),
                     0)
        self._expect(f"{reg.path} after writing all ones", await csr.read(reg.addr),
                     before & ~w1c)

    async def _check_queue(self, q):
        csr = self.env.csr
        regs = [r for r in self.rdl.regs if r.queue == q]
        ctrl = next(r for r in regs if r.name == "CTRL")
        head = next(r for r in regs if r.name == "SQ_HEAD")
        present = q < self.env.cfg.num_queues
        if not present:
            for reg in regs:
                await self._check_refused(f"{reg.path} (absent queue)", reg.addr)
            return
        await csr.write(ctrl.addr, 0)
        for reg in regs:
            if reg is ctrl:
                continue
            if any(f.plain_rw for f in reg.fields):
                await self._check_rw(reg)
            elif any(f.writable for f in reg.fields):
                await self._check_w1c(reg)
            else:
                # Read-only register (CQ_TAIL, QSTATUS, CPL_FAIL_IDX): writes answer SLVERR.
                await self._check_refused(f"{reg.path} (read-only)", reg.addr)
        # QCTRL: RESTART is single-pulse and reads 0. With the queue enabled (and the global
        # enable off) SQ_HEAD ignores writes.
        tail = next(r for r in regs if r.name == "SQ_TAIL")
        # Head equal to tail: the ring holds no descriptor, the queue stays idle.
        await csr.write(head.addr, 0x0003)
        await csr.write(tail.addr, 0x0003)
        all_ctrl = sum(f.mask for f in ctrl.fields if f.writable)
        await csr.write(ctrl.addr, 0xFFFF_FFFF)
        self._expect(f"{ctrl.path} after writing all ones (RESTART reads 0)",
                     await csr.read(ctrl.addr),
                     all_ctrl & ~ctrl.field("RESTART").mask)
        await csr.write(head.addr, 0x0005)
        self._expect(f"{head.path} written while the queue is enabled", await csr.read(head.addr),
                     0x0003)
        await self._check_rw(ctrl)
        await csr.write(head.addr, 0)
        await csr.write(tail.addr, 0)
        self._expect(f"{head.path} written while the queue is disabled",
                     await csr.read(head.addr), 0)

    async def _check_global(self):
        csr = self.env.csr
        for reg in self.rdl.regs:
            if reg.queue is not None or reg.name in ("IRQ_STATUS", "IRQ_TEST") or \
                    self._lasting(reg) or reg.addr in RAS_RANGE:
                continue
            if any(f.plain_rw for f in reg.fields):
                await self._check_rw(reg)
            elif reg.name == "CTRL":
                await csr.write(reg.addr, 0)
            else:
                await self._check_refused(f"{reg.path} (read-only)", reg.addr)
        await csr.write(R.CTRL, R.CTRL_ABORT)
        self._expect("CTRL (ABORT is single-pulse)", await csr.read(R.CTRL), 0)
        self._expect("IRQ_TEST (write-only)", await csr.read(R.IRQ_TEST), 0)

    async def _check_strobes(self):
        csr = self.env.csr
        reg = self.rdl.reg("QUEUE[0].SQ_BASE_HI")
        await csr.write(reg.addr, 0x1122_3344)
        for lane, byte in ((2, 0xAB), (0, 0xCD), (3, 0xEF)):
            resp = await csr.master.write(reg.addr + lane, bytes([byte]), prot=PROT_DRIVER)
            if int(resp.resp) != 0:
                csr.errors.append(f"CSR byte write 0x{reg.addr + lane:03x}: response {resp.resp}")
        self._expect(f"{reg.path} after byte writes", await csr.read(reg.addr), 0xEFAB_33CD)
        await csr.write(reg.addr, 0)

    async def _check_unmapped(self):
        csr = self.env.csr
        for addr in range(0, WINDOW_BYTES, 4):
            if addr in self.rdl.by_addr:
                continue
            self._expect(f"unmapped 0x{addr:03x} write response",
                         await csr.raw_write(addr, 0xFFFF_FFFF), 2)
            self._expect(f"unmapped 0x{addr:03x} read", await csr.raw_read(addr), (0, 2))

    async def _check_irqs(self):
        env = self.env
        csr = env.csr
        nq = env.cfg.num_queues
        all_bits = ((1 << nq) - 1) | R.IRQ_ERR
        qmask = (1 << nq) - 1
        for enable in (0, 0x1FF, 0x1 | R.IRQ_ERR):
            await csr.write(R.IRQ_ENABLE, enable)
            await csr.write(R.IRQ_TEST, 0x1FF)
            await ClockCycles(env.clk, 4)
            self._expect("IRQ_STATUS after IRQ_TEST", await csr.read(R.IRQ_STATUS), all_bits)
            self._expect("irq_cq_o", int(env.dut.irq_cq_o.value), enable & qmask)
            self._expect("irq_err_o", int(env.dut.irq_err_o.value),
                         int(bool(enable & R.IRQ_ERR)))
            await csr.write(R.IRQ_STATUS, 0x1)
            self._expect("IRQ_STATUS after W1C of bit 0", await csr.read(R.IRQ_STATUS),
                         all_bits & ~0x1)
            await csr.write(R.IRQ_STATUS, 0x1FF)
            await ClockCycles(env.clk, 4)
            self._expect("IRQ_STATUS after W1C", await csr.read(R.IRQ_STATUS), 0)
            self._expect("irq_cq_o after W1C", int(env.dut.irq_cq_o.value), 0)
            self._expect("irq_err_o after W1C", int(env.dut.irq_err_o.value), 0)
        self._expect("IRQ_ENABLE read back", await csr.read(R.IRQ_ENABLE), 0x1 | R.IRQ_ERR)
        await csr.write(R.IRQ_ENABLE, 0)

    async def body(self):
        self.rdl = HceRdlMap()
        self._check_source_config()
        await self._check_resets()
        for q in range(self.rdl.num_queue_blocks):
            await self._check_queue(q)
        await self._check_strobes()
        await self._check_global()
        await self._check_irqs()
        await self._check_unmapped()
        # The refused accesses above set ERR_CAUSE (and through it IRQ_STATUS.ERR): clear them
        # before the registers are compared with their reset values again.
        await self.env.csr.write(0x030, 0xFF)
        await self.env.csr.write(R.IRQ_STATUS, 0x1FF)
        # The read/write checks leave 0 behind: registers whose reset value is not 0
        # (COAL_CTRL, IRQ_COAL, PERF_CTRL) get it back before the second comparison.
        for reg in self.rdl.regs:
            if not self._absent(reg) and not self._lasting(reg) and \
                    any(f.plain_rw for f in reg.fields) and self._reset_value(reg):
                await self.env.csr.write(reg.addr, self._reset_value(reg))
        await self._check_resets()
        self.report(f"{self.get_type_name()} ({self.env.cfg.name}): {len(self.rdl.regs)} "
                    f"registers of the SystemRDL source checked")
