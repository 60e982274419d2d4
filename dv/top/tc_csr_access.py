"""CSR periphery: AxPROT access rules, SLVERR, IP_ID, CAP_FEAT and CFG_LOCK.QCFG.

From the CSR periphery specification ("Responses", "Access rules", "Configuration locks", "IP
identification and capabilities"), typed in here as the expected table (the design is never the
reference):

* Every register class under all eight AxPROT values: reads of registers outside the key range
  answer OKAY under any AxPROT; writes of CTRL, CFG_LOCK, COAL_CTRL and the queue
  configuration (SQ_BASE, CQ_BASE, SIZE, QCTRL, SQ_HEAD, IRQ_COAL) need AxPROT[0] = 1 and
  AxPROT[1] = 0, writes of IRQ_ENABLE and PERF_CTRL need AxPROT[0] = 1, the doorbells SQ_TAIL
  and CQ_HEAD take any AxPROT. A refused write
  answers SLVERR and leaves the register as it was; AxPROT[2] never matters.
* Unmapped offsets in every range (global, RAS, key, performance counters, queue block,
  absent queue, above 0x800, the BYTES counters, which are not built) answer SLVERR to reads
  (data 0) and writes; writes to read-only registers (VERSION, IP_ID, CAP_FEAT, STATUS,
  CQ_TAIL, QSTATUS, a counter) answer SLVERR.
* IP_ID reads 0x41424845; CAP_FEAT reads exactly the features this build runs (SLVERR,
  AxPROT, CFG_LOCK, ERR_CAUSE, coalescing (run in tc_csr_coal.py), the RAS unit (run in the
  RAS groups), the key CSR path and the load port: 0x1DF; the performance counters lack BYTES
  and read 0) and
  CAP_ALGS.KEY_STORE and .HMAC are 1 (an OP_MAC job runs in tc_key_mac.py).
* ERR_CAUSE: a refused read of an unmapped offset sets DECODE, ERR_ADDR holds that access
  (VALID, WRITE 0, its AxPROT and address) and later refusals do not replace it; a refused
  write under AxPROT sets PROT; IRQ_STATUS.ERR is set; with ERR_CAUSE_EN 0 a refusal sets its
  cause but not IRQ_STATUS.ERR; writing 1 clears the causes and, with the last access cause,
  ERR_ADDR.
* QERR.CFG_REFUSED: a SIZE or ring-base write while the queue is enabled answers SLVERR, keeps
  the register and sets it; a QERR write of 0, or under AxPROT[0] = 0, leaves it; writing 1
  clears it; CPL_FAIL_IDX reads 0 and refuses writes.
* CFG_LOCK.QCFG: ring base, SIZE, SQ_HEAD, IRQ_COAL and COAL_CTRL writes answer SLVERR and
  change nothing; a QCTRL
  write may still set ENABLE, and answers SLVERR (keeping HALT_ON_ERR and WEIGHT) if it tried
  to change them. The test ends with a reset of the bus domain, which clears CFG_LOCK.
"""

from hce_test_base import HceBaseTest
from hce_tb_regs import HceRegs as R

OKAY = 0
SLVERR = 2
IP_ID = 0x018
CAP_FEAT = 0x01C
CFG_LOCK = 0x03C
CFG_LOCK_QCFG = 1
IP_ID_VALUE = 0x4142_4845
CAP_FEAT_VALUE = 0x1DF
COAL_CTRL = 0x02C
IRQ_COAL = 0x34
PERF_CTRL = 0x300
ERR_CAUSE = 0x030
ERR_CAUSE_EN = 0x034
ERR_ADDR = 0x038
CAUSE_DECODE = 1 << 3
CAUSE_PROT = 1 << 4
CAUSE_LOCKED = 1 << 5
QERR = 0x2C
QERR_CFG_REFUSED = 1 << 1
CPL_FAIL_IDX = 0x30
CAP_ALGS_HMAC = 1 << 24
CAP_ALGS_KEY_STORE = 1 << 29


def priv(prot):
    return bool(prot & 1)


def priv_sec(prot):
    return bool(prot & 1) and not prot & 2


class HceCsrAccessTest(HceBaseTest):
    """Access rules, refusals and configuration locks of the CSR block."""

    max_cycles = 20_000

    def _expect(self, what, got, exp):
        if got != exp:
            self.env.driver.errors.append(f"{self.get_type_name()}: {what}: {got!r}, "
                                          f"expected {exp!r}")

    async def _write_rule(self, name, addr, value, rule, restore):
        """Write `value` under every AxPROT; the rule says which ones may write."""
        csr = self.env.csr
        for prot in range(8):
            await csr.write(addr, restore)
            resp = await csr.raw_write(addr, value, prot)
            allowed = rule(prot)
            self._expect(f"{name} write with AxPROT {prot}", resp, OKAY if allowed else SLVERR)
            data, rresp = await csr.raw_read(addr, prot)
            self._expect(f"{name} read with AxPROT {prot}", rresp, OKAY)
            self._expect(f"{name} after the write with AxPROT {prot}", data,
                         value if allowed else restore)
        await csr.write(addr, restore)

    async def body(self):
        env = self.env
        csr = env.csr
        nq = env.cfg.num_queues
        # Identification and capabilities.
        self._expect("IP_ID", await csr.read(IP_ID), IP_ID_VALUE)
        self._expect("CAP_FEAT", await csr.read(CAP_FEAT), CAP_FEAT_VALUE)
        algs = await csr.read(R.CAP_ALGS)
        self._expect("CAP_ALGS.HMAC and KEY_STORE", algs & (CAP_ALGS_HMAC | CAP_ALGS_KEY_STORE),
                     CAP_ALGS_HMAC | CAP_ALGS_KEY_STORE)
        # Error causes and the first refused access.
        self._expect("ERR_CAUSE out of reset", await csr.read(ERR_CAUSE), 0)
        self._expect("ERR_CAUSE_EN out of reset", await csr.read(ERR_CAUSE_EN), 0xFF)
        self._expect("refused read", await csr.raw_read(0x044, 3), (0, SLVERR))
        self._expect("ERR_CAUSE after it", await csr.read(ERR_CAUSE), CAUSE_DECODE)
        self._expect("ERR_ADDR after it", await csr.read(ERR_ADDR), (1 << 31) | (3 << 13) | 0x044)
        self._expect("refused write", await csr.raw_write(R.CTRL, 1, 0), SLVERR)
        self._expect("ERR_CAUSE after both", await csr.read(ERR_CAUSE), CAUSE_DECODE | CAUSE_PROT)
        self._expect("ERR_ADDR keeps the first", await csr.read(ERR_ADDR),
                     (1 << 31) | (3 << 13) | 0x044)
        self._expect("IRQ_STATUS.ERR", (await csr.read(R.IRQ_STATUS)) & R.IRQ_ERR, R.IRQ_ERR)
        await csr.write(ERR_CAUSE, CAUSE_DECODE)
        self._expect("ERR_ADDR with PROT still set", (await csr.read(ERR_ADDR)) >> 31, 1)
        await csr.write(ERR_CAUSE, CAUSE_PROT)
        self._expect("ERR_CAUSE cleared", await csr.read(ERR_CAUSE), 0)
        self._expect("ERR_ADDR cleared", await csr.read(ERR_ADDR), 0)
        await csr.write(R.IRQ_STATUS, R.IRQ_ERR)
        await csr.write(ERR_CAUSE_EN, 0)
        self._expect("refused write, causes disabled", await csr.raw_write(R.VERSION, 1), SLVERR)
        self._expect("ERR_CAUSE with causes disabled", await csr.read(ERR_CAUSE), CAUSE_DECODE)
        self._expect("ERR_ADDR of the write", await csr.read(ERR_ADDR),
                     (1 << 31) | (1 << 12) | (1 << 13) | R.VERSION)
        self._expect("IRQ_STATUS.ERR with causes disabled",
                     (await csr.read(R.IRQ_STATUS)) & R.IRQ_ERR, 0)
        await csr.write(ERR_CAUSE, 0xFF)
        # Access rules by class (the queues stay disabled, so no descriptor is fetched).
        q0 = R.q(0, 0)
        await self._write_rule("CTRL", R.CTRL, R.CTRL_ENABLE, priv_sec, 0)
        await self._write_rule("IRQ_ENABLE", R.IRQ_ENABLE, 0x101, priv, 0)
        await self._write_rule("SQ_BASE_LO", q0 + R.SQ_BASE_LO, 0x1234_5640, priv_sec, 0)
        await self._write_rule("CQ_BASE_HI", q0 + R.CQ_BASE_HI, 0x0000_00AB, priv_sec, 0)
        await self._write_rule("SIZE", q0 + R.SIZE, 0x0000_0304, priv_sec, 0)
        await self._write_rule("QCTRL", q0 + R.QCTRL, 0x0000_0302, priv_sec, 0)
        await self._write_rule("SQ_TAIL", q0 + R.SQ_TAIL, 0x0000_0003, lambda p: True, 0)
        await self._write_rule("CQ_HEAD", q0 + R.CQ_HEAD, 0x0000_0005, lambda p: True, 0)
        await self._write_rule("COAL_CTRL", COAL_CTRL, 0x5, priv_sec, 0x8)
        await self._write_rule("IRQ_COAL", q0 + IRQ_COAL, 0x00A0_0003, priv_sec, 0x1)
        await self._write_rule("PERF_CTRL", PERF_CTRL, 0x0, priv, 0x1)
        # Refused accesses: unmapped offsets and writes to read-only registers.
        unmapped = [0x040, 0x0FC, 0x138, 0x1FC, 0x258, 0x2FC, 0x304, 0x334, 0x33C, 0x380,
                    0x3BC, 0x3E0, 0x3FC, R.q(0, 0x38), R.q(0, 0x3C), 0x800,
                    0xFFC]
        if nq < 8:
            unmapped += [R.q(nq, R.SQ_BASE_LO), R.q(7, R.QSTATUS), 0x340 + 8 * nq, 0x37C]
        if env.cfg.num_cores < 4:
            unmapped += [0x3C0 + 8 * env.cfg.num_cores, 0x3DC]
        for addr in unmapped:
            for prot in (0, 1, 2, 3):
                self._expect(f"unmapped 0x{addr:03x} read, AxPROT {prot}",
                             await csr.raw_read(addr, prot), (0, SLVERR))
                self._expect(f"unmapped 0x{addr:03x} write, AxPROT {prot}",
                             await csr.raw_write(addr, 0xFFFF_FFFF, prot), SLVERR)
        for addr in (R.VERSION, IP_ID, CAP_FEAT, R.STATUS, R.CAP_ALGS, q0 + R.CQ_TAIL,
                     q0 + R.QSTATUS, 0x308, 0x344, 0x3C0):
            before = await csr.read(addr)
            self._expect(f"write of read-only 0x{addr:03x}",
                         await csr.raw_write(addr, 0xFFFF_FFFF), SLVERR)
            self._expect(f"read-only 0x{addr:03x} after the write", await csr.read(addr),
                         before)
        # CFG_LOCK.QCFG.
        await csr.write(q0 + R.SQ_BASE_LO, 0x0000_1000)
        await csr.write(q0 + R.QCTRL, 0x0000_0202)
        self._expect("CFG_LOCK write of 0", await csr.raw_write(CFG_LOCK, 0), OKAY)
        self._expect("CFG_LOCK after writing 0", await csr.read(CFG_LOCK), 0)
        await csr.write(CFG_LOCK, CFG_LOCK_QCFG)
        self._expect("CFG_LOCK", await csr.read(CFG_LOCK), CFG_LOCK_QCFG)
        for off in (R.SQ_BASE_LO, R.SQ_BASE_HI, R.CQ_BASE_LO, R.CQ_BASE_HI, R.SIZE, R.SQ_HEAD,
                    IRQ_COAL):
            before = await csr.read(q0 + off)
            self._expect(f"queue offset 0x{off:02x} write under CFG_LOCK.QCFG",
                         await csr.raw_write(q0 + off, 0x0000_2040), SLVERR)
            self._expect(f"queue offset 0x{off:02x} after it", await csr.read(q0 + off), before)
        self._expect("COAL_CTRL write under CFG_LOCK.QCFG", await csr.raw_write(COAL_CTRL, 0x3),
                     SLVERR)
        self._expect("COAL_CTRL after it", await csr.read(COAL_CTRL), 0x8)
        self._expect("QCTRL changing WEIGHT under CFG_LOCK.QCFG",
                     await csr.raw_write(q0 + R.QCTRL, 0x0000_0302), SLVERR)
        self._expect("QCTRL after it", await csr.read(q0 + R.QCTRL), 0x0000_0202)
        self._expect("QCTRL changing only ENABLE under CFG_LOCK.QCFG",
                     await csr.raw_write(q0 + R.QCTRL, 0x0000_0203), OKAY)
        self._expect("QCTRL after it", await csr.read(q0 + R.QCTRL), 0x0000_0203)
        await csr.write(q0 + R.QCTRL, 0x0000_0202)
        self._expect("CFG_LOCK write of 0 (no clear)", await csr.raw_write(CFG_LOCK, 0), OKAY)
        self._expect("CFG_LOCK still set", await csr.read(CFG_LOCK), CFG_LOCK_QCFG)
        self.report(f"{self.get_type_name()} ({env.cfg.name}): {len(unmapped)} unmapped "
                    f"offsets, 8 register classes under 8 AxPROT values")
        await env.reset()
        self._expect("CFG_LOCK after the bus reset", await csr.read(CFG_LOCK), 0)
        await csr.write(q0 + R.SQ_BASE_LO, 0x0000_1000)
        self._expect("SQ_BASE_LO writable again", await csr.read(q0 + R.SQ_BASE_LO), 0x1000)
        await self._cfg_refused(q0)

    async def _cfg_refused(self, q0):
        """QERR.CFG_REFUSED (programming model, "Setting a queue up again"; RAS unit
        microarchitecture, "Registers"): a SIZE or ring-base write while the queue is enabled
        answers SLVERR, keeps the register and sets CFG_REFUSED; a QERR write of 0 or one
        under AxPROT[0] = 0 leaves it; writing 1 clears it. CPL_FAIL_IDX is read only."""
        csr = self.env.csr
        await csr.write(ERR_CAUSE_EN, 0)
        await csr.write(q0 + R.SIZE, 0x0000_0304)
        # Queue enabled, global enable 0: no descriptor is fetched.
        await csr.write(q0 + R.QCTRL, 0x0000_0001)
        self._expect("QERR with the queue enabled", await csr.read(q0 + QERR), 0)
        for name, off in (("SIZE", R.SIZE), ("SQ_BASE_LO", R.SQ_BASE_LO),
                          ("CQ_BASE_HI", R.CQ_BASE_HI)):
            before = await csr.read(q0 + off)
            self._expect(f"{name} write while enabled",
                         await csr.raw_write(q0 + off, 0x0000_0540), SLVERR)
            self._expect(f"{name} after it", await csr.read(q0 + off), before)
            self._expect(f"QERR after the refused {name} write", await csr.read(q0 + QERR),
                         QERR_CFG_REFUSED)
            self._expect("QERR write of 0", await csr.raw_write(q0 + QERR, 0), OKAY)
            self._expect("QERR write under AxPROT 0",
                         await csr.raw_write(q0 + QERR, QERR_CFG_REFUSED, 0), SLVERR)
            self._expect("QERR after both", await csr.read(q0 + QERR), QERR_CFG_REFUSED)
            self._expect("QERR write of 1 to CFG_REFUSED",
                         await csr.raw_write(q0 + QERR, QERR_CFG_REFUSED), OKAY)
            self._expect(f"QERR cleared after {name}", await csr.read(q0 + QERR), 0)
        self._expect("CPL_FAIL_IDX", await csr.read(q0 + CPL_FAIL_IDX), 0)
        self._expect("CPL_FAIL_IDX write", await csr.raw_write(q0 + CPL_FAIL_IDX, 1), SLVERR)
        await csr.write(q0 + R.QCTRL, 0)
        self._expect("SIZE write while disabled", await csr.raw_write(q0 + R.SIZE, 0x0000_0505),
                     OKAY)
        self._expect("QERR after an accepted SIZE write", await csr.read(q0 + QERR), 0)
        await csr.write(ERR_CAUSE, 0xFF)
        await csr.write(ERR_CAUSE_EN, 0xFF)
