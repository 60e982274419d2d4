"""The RAS register range against the RAS unit microarchitecture's register table.

Out of reset every RAS register reads its table reset value (RAS_TIME reads a count that grows
with the cycles between two reads; SCRUB_STATUS has PASS[PREFETCH] set, since the scrubber of
the empty prefetch buffer completes a pass every NumQueues x 4 cycles at the reset SCRUB_CTRL); INJ_PAR of cores not built read 0 and ignore writes. The RW
fields (RAS_CAUSE_EN, CORR_THRESH, SCRUB_CTRL, TIMEOUT_CTRL, RAS_CTRL.LOG_CORR) read back two
patterns within their fields; the pulse fields and ERRLOG_POP read 0. An injection register
takes its fields while not armed, is armed by ARM = 1, ignores every write while armed except
ARM = 0, which disarms it. The reserved offsets of the range answer SLVERR, read 0 and ignore
writes (CSR periphery specification, "Responses").
Registers come from the reference model's table (hce_ras_model.RAS_REGS).
"""

from cocotb.triggers import ClockCycles

import hce_ras_model as rm
from hce_ras_test_base import INJ_ARM, REG, HceRasTestBase

SCRUB_PASS_PREFETCH = 1 << 0
RESERVED = [0x138, 0x13C] + list(range(0x164, 0x180, 4)) + [0x19C] + \
    list(range(0x1B0, 0x200, 4))


class HceRasRegsTest(HceRasTestBase):
    """Reset values, access types and reserved offsets of the RAS range."""

    max_cycles = 20_000

    def _field_mask(self, fields, kinds):
        return sum(((1 << w) - 1) << lsb for lsb, w, kind, _ in fields if kind in kinds)

    async def _resets(self):
        cores = self.env.cfg.num_cores
        for name, _, fields in rm.RAS_REGS:
            got = await self.rd(name)
            if name == "RAS_TIME":
                later = await self.rd(name)
                if later <= got:
                    self.error(f"RAS_TIME {got} then {later}: not counting")
                continue
            want = rm.reg_reset(fields)
            if name.startswith("INJ_PAR[") and int(name[8]) >= cores:
                want = 0
            if name == "SCRUB_STATUS":
                # SCRUB_CTRL enables every scrubber out of reset; the prefetch buffer's walk
                # skips its empty words one per cycle, so its PASS is set within a few cycles.
                want |= SCRUB_PASS_PREFETCH
            self.expect_eq(f"{name} out of reset", got, want)

    async def _rw(self):
        rng = self.env.rng
        for name in ("RAS_CAUSE_EN", "CORR_THRESH", "SCRUB_CTRL", "TIMEOUT_CTRL", "RAS_CTRL"):
            fields = next(f for n, _, f in rm.RAS_REGS if n == name)
            mask = self._field_mask(fields, ("RW",))
            reset = rm.reg_reset(fields)
            for pattern in (0xFFFF_FFFF, rng.getrandbits(32)):
                if name == "RAS_CTRL":
                    pattern &= ~0x6  # not the clear pulses (tested by the log test)
                await self.wr(name, pattern)
                self.expect_eq(f"{name} after writing 0x{pattern:08x}", await self.rd(name),
                               pattern & mask)
            await self.wr(name, reset)
            self.expect_eq(f"{name} restored", await self.rd(name), reset)
        await self.wr("ERRLOG_POP", 1)
        self.expect_eq("ERRLOG_POP reads 0", await self.rd("ERRLOG_POP"), 0)

    async def _rwa(self):
        cores = self.env.cfg.num_cores
        names = ["INJ_" + rm.SRC_NAMES[s] for s in rm.RAM_SOURCES] + \
            [f"INJ_PAR[{c}]" for c in range(4)]
        for name in names:
            fields = next(f for n, _, f in rm.RAS_REGS if n == name)
            rwa = self._field_mask(fields, ("RWA",)) & ~INJ_ARM
            absent = name.startswith("INJ_PAR[") and int(name[8]) >= cores
            first = 0x1234_5678 & rwa
            await self.wr(name, first)
            self.expect_eq(f"{name} fields while not armed", await self.rd(name),
                           0 if absent else first)
            # Arm with a position no access reaches while the engine is idle.
            await self.wr(name, first | INJ_ARM)
            self.expect_eq(f"{name} armed", await self.rd(name), 0 if absent else first | INJ_ARM)
            await self.wr(name, (0x0BAD_CAFE & rwa) | INJ_ARM)
            self.expect_eq(f"{name} written while armed", await self.rd(name),
                           0 if absent else first | INJ_ARM)
            await self.wr(name, first)
            self.expect_eq(f"{name} after ARM = 0", await self.rd(name), 0 if absent else first)
            await self.wr(name, 0)

    async def _reserved(self):
        slverr = 2
        for addr in RESERVED:
            wresp = await self.env.csr.raw_write(addr, 0xFFFF_FFFF)
            got, rresp = await self.env.csr.raw_read(addr)
            if wresp != slverr or rresp != slverr:
                self.error(f"reserved RAS offset 0x{addr:03x}: write response {wresp}, read "
                           f"response {rresp}, expected SLVERR")
            if got:
                self.error(f"reserved RAS offset 0x{addr:03x} reads 0x{got:08x}")

    async def body(self):
        await ClockCycles(self.env.clk, 10)
        await self._resets()
        await self._rw()
        await self._rwa()
        await self._reserved()
        self.report(f"{self.get_type_name()} ({self.env.cfg.name}): {len(REG)} RAS registers "
                    f"and {len(RESERVED)} reserved offsets checked")
