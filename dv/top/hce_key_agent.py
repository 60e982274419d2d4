"""Key port agent: loads key slots over hce_top's sideband key port (valid/ready).

A key is presented with key_valid_i and its slot, 512-bit data (byte 0 in bits 7:0), length in
bytes and policy word, and held until key_ready_o is seen high at a rising aclk edge.
"""

from cocotb.triggers import RisingEdge


class HceKeyAgent:
    """Drives the key port; idle (valid low) unless a load is in progress."""

    def __init__(self, dut, clk):
        self.dut = dut
        self.clk = clk
        self.idle()

    def idle(self):
        self.dut.key_valid_i.value = 0
        self.dut.key_slot_i.value = 0
        self.dut.key_data_i.value = 0
        self.dut.key_len_i.value = 0
        self.dut.key_policy_i.value = 0

    async def load(self, slot, key, policy, max_cycles=1000):
        self.dut.key_slot_i.value = slot
        self.dut.key_data_i.value = int.from_bytes(bytes(key).ljust(64, b"\0"), "little")
        self.dut.key_len_i.value = len(key)
        self.dut.key_policy_i.value = policy
        self.dut.key_valid_i.value = 1
        for _ in range(max_cycles):
            await RisingEdge(self.clk)
            if int(self.dut.key_ready_o.value):
                break
        else:
            raise RuntimeError(f"key port: key_ready_o not seen in {max_cycles} cycles")
        self.idle()
