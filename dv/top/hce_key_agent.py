"""Key port agent: loads, zeroizes and locks key slots over hce_top's sideband key port.

An operation is presented with key_valid_i and its op (key_op_e), slot, 512-bit data (byte 0 in
bits 7:0), length in bytes and policy word, and held until key_ready_o is seen high at a rising
aclk edge (the key store microarchitecture, "Load port"). operate() then waits for the done
report (key_done_o) and returns its reason (key_refuse_e, 0 = taken). Every transfer and report
is counted, so that a test can show the port's checkers saw traffic.
"""

from cocotb.triggers import RisingEdge

KEY_OP_LOAD = 0
KEY_OP_LOAD_LOCK = 1
KEY_OP_ZEROIZE = 2
KEY_OP_LOCK = 3


class HceKeyAgent:
    """Drives the key port; idle (valid low, data zero) unless an operation is in progress."""

    def __init__(self, dut, clk):
        self.dut = dut
        self.clk = clk
        self.transfers = 0
        self.reports = []
        self.latencies = []           # aclk cycles from a transfer to its done report
        self.idle()

    def idle(self):
        self.dut.key_valid_i.value = 0
        self.dut.key_op_i.value = 0
        self.dut.key_slot_i.value = 0
        self.dut.key_data_i.value = 0
        self.dut.key_len_i.value = 0
        self.dut.key_policy_i.value = 0

    async def send(self, op, slot, key=b"", policy=0, length=None, max_cycles=2000):
        """Present one operation until it is taken (no wait for its report)."""
        self.dut.key_op_i.value = op
        self.dut.key_slot_i.value = slot
        self.dut.key_data_i.value = int.from_bytes(bytes(key)[:64].ljust(64, b"\0"), "little")
        self.dut.key_len_i.value = len(key) if length is None else length
        self.dut.key_policy_i.value = policy
        self.dut.key_valid_i.value = 1
        for _ in range(max_cycles):
            await RisingEdge(self.clk)
            if int(self.dut.key_ready_o.value):
                break
        else:
            raise RuntimeError(f"key port: key_ready_o not seen in {max_cycles} cycles")
        self.transfers += 1
        self.idle()

    async def wait_done(self, max_cycles=200_000):
        """Wait for the next done report; returns (reason, slot)."""
        for cycle in range(max_cycles):
            await RisingEdge(self.clk)
            if int(self.dut.key_done_o.value):
                self.latencies.append(cycle + 1)
                rpt = (int(self.dut.key_done_code_o.value), int(self.dut.key_done_slot_o.value))
                self.reports.append(rpt)
                return rpt
        raise RuntimeError(f"key port: no done report in {max_cycles} cycles")

    async def operate(self, op, slot, key=b"", policy=0, length=None, max_cycles=200_000):
        """One operation and its done report: returns the refusal reason (0 = taken)."""
        await self.send(op, slot, key, policy, length)
        reason, got_slot = await self.wait_done(max_cycles)
        if got_slot != slot & 0xF:
            raise RuntimeError(f"key port: done report names slot {got_slot}, sent {slot}")
        return reason

    async def load(self, slot, key, policy, lock=False, max_cycles=200_000):
        return await self.operate(KEY_OP_LOAD_LOCK if lock else KEY_OP_LOAD, slot, key, policy,
                                  max_cycles=max_cycles)

    async def zeroize(self, slot, max_cycles=200_000):
        return await self.operate(KEY_OP_ZEROIZE, slot, max_cycles=max_cycles)

    async def lock(self, slot):
        return await self.operate(KEY_OP_LOCK, slot)
