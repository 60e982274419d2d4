"""Resets of one domain and the key store: every slot and lock cleared, keys usable again.

From the key store microarchitecture ("Reset"): a reset of the bus domain alone clears every
slot (each load count advances, every lock clears) and the key store refills its RAM before it
takes the next operation; a reset of the engine domain alone clears every slot as well. The
test loads a locked key over the port and a key over the CSRs, checks that a MAC job runs,
resets the bus domain alone (no job in flight), checks KEY_SLOT_VALID and KEY_SLOT_LOCKED read
0, that a MAC job on the old slot ends with ST_KEY_EMPTY and that the formerly locked slot
takes a new key whose MAC is right; then the same after a reset of the engine domain alone,
and a reset of both domains at the end (the programming model asks for it after an engine
reset alone).
"""

from cocotb.triggers import ClockCycles, FallingEdge

import hce_key_model as km
import hce_queue_model as qm
from hce_key_test_base import HceKeyTestBase

ALL_MODES = km.policy_word(qm.SHA2_MODES, qm.KMAC_MODES)


class HceKeyResetTest(HceKeyTestBase):
    """Slots after a reset of either domain alone."""

    max_cycles = 20_000

    async def _mac(self, slot, mode=qm.MODE_SHA256):
        env = self.env
        await env.driver.submit(0, [self.mac_desc(mode, slot, 200, 0)])
        await env.driver.wait_all()

    async def _after_reset(self, what):
        env = self.env
        env.driver.forget()
        env.model.__init__(env.cfg, env.mem, env.mem.fault, env.model.supported_opcodes)
        self.start_keys()
        await self.wait_key_ready()
        self.expect(f"KEY_SLOT_VALID after {what}", await env.csr.read(km.KEY_SLOT_VALID), 0)
        self.expect(f"KEY_SLOT_LOCKED after {what}", await env.csr.read(km.KEY_SLOT_LOCKED), 0)
        await self.setup_queues(queues=[0], sq_log2=3, cq_log2=3)
        await self._mac(1)                       # the queue model predicts ST_KEY_EMPTY
        self.expect(f"load of the slot locked before {what}",
                    await self.load(0, self.random_key(48), ALL_MODES), 0)
        await self._mac(0, qm.MODE_SHA384)

    async def body(self):
        env = self.env
        dut = env.dut
        self.start_keys()
        await self.setup_queues(queues=[0], sq_log2=3, cq_log2=3)
        self.expect("port LOAD_LOCK", await self.load(0, self.random_key(20), ALL_MODES,
                                                      lock=True), 0)
        self.expect("CSR LOAD", await self.load(1, self.random_key(33), ALL_MODES, via_csr=True),
                    0)
        await self._mac(1, qm.MODE_KMAC128)
        self.expect("KEY_SLOT_LOCKED", await env.csr.read(km.KEY_SLOT_LOCKED), 1)
        # Bus domain alone.
        env.driver.stop_head_updates()
        await env.csr.master.wait()
        dut.arst_ni.value = 0
        await ClockCycles(env.clk, 12)
        await FallingEdge(env.clk)
        dut.arst_ni.value = 1
        await ClockCycles(env.clk, 8)
        await self._after_reset("the bus reset alone")
        # Engine domain alone (no job in flight).
        env.driver.stop_head_updates()
        await env.csr.master.wait()
        dut.erst_ni.value = 0
        await ClockCycles(dut.eclk_i, 12)
        await FallingEdge(dut.eclk_i)
        dut.erst_ni.value = 1
        await ClockCycles(env.clk, 8)
        await self.wait_key_ready()
        self.expect("KEY_SLOT_VALID after the engine reset alone",
                    await env.csr.read(km.KEY_SLOT_VALID), 0)
        self.expect("KEY_SLOT_LOCKED after the engine reset alone",
                    await env.csr.read(km.KEY_SLOT_LOCKED), 0)
        env.driver.stop_head_updates()
        await env.csr.master.wait()
        await env.reset(cycles=12)
        await self._after_reset("the engine reset alone and a full reset")
        self.report(f"{self.get_type_name()} ({env.cfg.name}): {env.cpl_sb.summary()}")
