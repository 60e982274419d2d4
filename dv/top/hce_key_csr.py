"""Key store CSR path driver: stages a key in KEY_DATA, KEY_LEN and KEY_POLICY, writes KEY_CMD
and waits for KEY_STATUS.BUSY to clear (the key store microarchitecture, "CSR path").

operate() returns (reason, KEY_STATUS) and clears DONE and REFUSED afterwards; the command
write's response is checked by the CSR agent (OKAY) unless expect_slverr is set, when it must be
SLVERR.
"""

from cocotb.triggers import ClockCycles

import hce_key_model as km


class HceKeyCsr:
    """Loads, zeroizes and locks key slots through the KEY_* registers."""

    def __init__(self, csr, clk):
        self.csr = csr
        self.clk = clk

    async def stage(self, key, policy, length=None):
        """KEY_DATA0..15 (byte 4i in bits 7:0 of word i), KEY_LEN and KEY_POLICY."""
        padded = bytes(key).ljust(64, b"\0")[:64]
        for i in range(km.KEY_CSR_WORDS):
            await self.csr.write(km.KEY_DATA0 + 4 * i,
                                 int.from_bytes(padded[4 * i:4 * i + 4], "little"))
        await self.csr.write(km.KEY_LEN, len(key) if length is None else length)
        await self.csr.write(km.KEY_POLICY, policy)

    async def command(self, op, slot):
        """One KEY_CMD write; returns its BRESP."""
        return await self.csr.raw_write(km.KEY_CMD, ((op & 3) << 8) | (slot & 0xF))

    async def wait_idle(self, max_cycles=200_000):
        for _ in range(max_cycles // 8):
            status = await self.csr.read(km.KEY_STATUS)
            if not status & 1:
                return status
            await ClockCycles(self.clk, 8)
        raise RuntimeError(f"KEY_STATUS.BUSY still set after {max_cycles} cycles")

    async def operate(self, op, slot, key=b"", policy=0, length=None, max_cycles=200_000):
        if op in (km.KEY_OP_LOAD, km.KEY_OP_LOAD_LOCK):
            await self.stage(key, policy, length)
        resp = await self.command(op, slot)
        if resp != km.RESP_OKAY:
            raise RuntimeError(f"KEY_CMD write answered {resp}")
        status = await self.wait_idle(max_cycles)
        await self.csr.write(km.KEY_STATUS, 0x6)
        return (status >> 4) & 0x7, status

    async def load(self, slot, key, policy, lock=False):
        op = km.KEY_OP_LOAD_LOCK if lock else km.KEY_OP_LOAD
        return (await self.operate(op, slot, key, policy))[0]

    async def zeroize(self, slot):
        return (await self.operate(km.KEY_OP_ZEROIZE, slot))[0]

    async def lock(self, slot):
        return (await self.operate(km.KEY_OP_LOCK, slot))[0]
