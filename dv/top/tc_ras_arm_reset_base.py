"""Base of the tests of RAS injections armed across a reset of one domain alone.

Programming model ("Reset of one domain alone"): after a reset of the bus domain alone the
registers are reset as after a block reset, so an injection register that was armed reads 0
and nothing is injected afterwards; after a reset of the engine domain alone the registers
keep their state. RAS unit microarchitecture ("Injection", "Registers"): INJ_PAR[c] (ARM,
GROUP, KIND, BIT, WORD0) and the SECDED injection registers INJ_CTX, INJ_KEY and INJ_STACK
(ARM, ON_READ, DOUBLE, BIT0, BIT1), DONE once applied; the counters, RAS_CAUSE and the error
log. The base arms, pulses the reset through tc_reset_mac_base.pulse_domain_reset, sets the
queues up again and checks what the RAS unit shows afterwards: every counter 0, RAS_CAUSE 0,
the error log empty and irq_err_o never high (a rising edge of it after the reset is an
error). Expected records come from the queue, context and sequencer models; digests from
hashlib, MACs from cryptography (the digest scoreboard). The seed is printed at the start.
"""

import os

import cocotb
from cocotb.triggers import ClockCycles, RisingEdge

import hce_key_model as km
import hce_queue_model as qm
import tc_indep_ras_base as rb
from hce_key_test_base import HceKeyTestBase
from hce_tb_regs import HceRegs
from tc_chain_base import SCRUB_CTRL, SCRUB_INTERVAL_LSB, SCRUB_INTERVAL_RESET
from tc_reset_mac_base import pulse_domain_reset

ACLK_RESET_CYCLES = 20
# aclk cycles between arming and the reset: far more than a command's crossing to eclk.
ARM_SETTLE_CYCLES = 200
JOB_BYTES = 200
KEY_SLOT = 0
CTX_SLOT = 0
TREE_LEAVES = 16
HMAC_POLICY = km.policy_word((qm.MODE_SHA256,))
# The register fields (RAS unit microarchitecture, "Registers").
PAR_GROUP_LSB = 4
PAR_KIND_LSB = 8
PAR_BIT_LSB = 10
PAR_WORD0_LSB = 16
SECDED_BIT0_LSB = 8
SECDED_BIT1_LSB = 16


def par_word(group, kind, bit, word0):
    """An armed INJ_PAR value."""
    return (rb.INJ_ARM | group << PAR_GROUP_LSB | kind << PAR_KIND_LSB | bit << PAR_BIT_LSB
            | word0 << PAR_WORD0_LSB)


def secded_word(on_read, bit0, bit1):
    """An armed two-bit INJ_<RAM> value."""
    return (rb.INJ_ARM | (rb.INJ_ON_READ if on_read else 0) | rb.INJ_DOUBLE
            | bit0 << SECDED_BIT0_LSB | bit1 << SECDED_BIT1_LSB)


class HceRasArmResetBase(HceKeyTestBase):
    """Arm, reset one domain alone, set up again, run jobs, check the RAS unit."""

    async def body(self):
        env = self.env
        self.report(f"{self.get_type_name()} ({env.cfg.name}): seed HCE_SEED="
                    f"{os.environ.get('HCE_SEED', '1')} (rerun with that HCE_SEED)")
        self.start_keys()
        self.err_irq_rises = 0
        self._irq_task = None
        await self.setup_queues(sq_log2=5, cq_log2=5)
        await self.arm_body()
        if self._irq_task is not None:
            self._irq_task.cancel()
        self.report(f"{self.get_type_name()} ({env.cfg.name}): {env.cpl_sb.summary()}, "
                    f"{env.digest_sb.checked} digests checked")

    async def arm_body(self):
        raise NotImplementedError

    def error(self, text):
        self.env.driver.errors.append(f"{self.get_type_name()}: {text}")

    # ---- arming -----------------------------------------------------------------------------
    def par_addr(self, core):
        return rb.INJ_PAR0 + 4 * core

    async def arm_par_all(self, group, kind, bit, word0):
        """INJ_PAR of every core, with no job running (so that it stays armed)."""
        for core in range(self.env.cfg.num_cores):
            await self.env.csr.write(self.par_addr(core), par_word(group, kind, bit, word0))

    async def scrub_off(self):
        """No scrub read before the reset may take an armed read injection."""
        await self.env.csr.write(SCRUB_CTRL, SCRUB_INTERVAL_RESET << SCRUB_INTERVAL_LSB)

    async def expect_armed(self, addrs, what):
        for addr in addrs:
            value = await self.env.csr.read(addr)
            if not value & rb.INJ_ARM or value & rb.INJ_DONE:
                self.error(f"{what}: register 0x{addr:03x} reads 0x{value:08x}, expected ARM "
                           f"1 and DONE 0")

    # ---- resets -----------------------------------------------------------------------------
    async def bus_reset(self):
        """arst_ni alone low for 20 aclk cycles with no traffic, once the armed commands have
        had time to cross to eclk; the queues set up again."""
        env = self.env
        await ClockCycles(env.clk, ARM_SETTLE_CYCLES)
        await pulse_domain_reset(env, "aclk", cycles=ACLK_RESET_CYCLES)
        env.model.__init__(env.cfg, env.mem, env.mem.fault, env.model.supported_opcodes)
        self.start_keys()
        await self.wait_key_ready()
        self.watch_err_irq()
        await self.setup_queues(sq_log2=5, cq_log2=5)

    async def engine_reset(self):
        """erst_ni alone low with no traffic: key slots and contexts are lost."""
        env = self.env
        await ClockCycles(env.clk, ARM_SETTLE_CYCLES)
        await pulse_domain_reset(env, "eclk")
        for slot in list(env.model.keys):
            self.slot_emptied(slot)
        await self.wait_key_ready()

    def watch_err_irq(self):
        """Count every rising edge of irq_err_o from now on."""
        async def watch():
            while True:
                await RisingEdge(self.env.dut.irq_err_o)
                self.err_irq_rises += 1

        if self._irq_task is None:
            self._irq_task = cocotb.start_soon(watch())

    # ---- jobs -------------------------------------------------------------------------------
    def sha256_jobs(self, count):
        return [self.env.gen.hash_job(qm.MODE_SHA256, JOB_BYTES) for _ in range(count)]

    async def run_sha256(self, per_queue, alt_status=()):
        """SHA-256 jobs of 200 bytes on every queue; each may end with alt_status too."""
        env = self.env
        exps = []
        for q in range(env.cfg.num_queues):
            for exp in await env.driver.submit(q, self.sha256_jobs(per_queue)):
                exp.alt_status = tuple(alt_status)
                exps.append(exp)
        await env.driver.wait_all(max_idle=20_000)
        return exps

    async def run_key_jobs(self):
        """A key loaded over the port (key store writes) and HMAC-SHA-256 jobs on it (key
        fetches)."""
        env = self.env
        key = self.random_key(64)
        self.expect(f"load of slot {KEY_SLOT}", await self.load(KEY_SLOT, key, HMAC_POLICY), 0)
        await env.driver.submit(0, [self.mac_desc(qm.MODE_SHA256, KEY_SLOT, JOB_BYTES, 0)
                                    for _ in range(3)])
        await env.driver.wait_all(max_idle=20_000)

    async def run_ctx_jobs(self):
        """A SHA-256 session (context saves and restores) on queue 0."""
        env = self.env
        gen = env.gen
        rng = env.rng
        parts = [gen.session_part(qm.OP_INIT, qm.MODE_SHA256, CTX_SLOT, rng.randbytes(150)),
                 gen.session_part(qm.OP_UPDATE, qm.MODE_SHA256, CTX_SLOT, rng.randbytes(130)),
                 gen.session_part(qm.OP_FINAL, qm.MODE_SHA256, CTX_SLOT, rng.randbytes(70))]
        for part in parts:
            await env.driver.submit(0, [part])
            await env.driver.wait_all(max_idle=20_000)

    async def run_stack_jobs(self):
        """A SHA-256 tree job (node stack pushes and pops) on queue 0."""
        env = self.env
        await env.driver.submit(0, [env.gen.random_tree_job(qm.MODE_SHA256, TREE_LEAVES,
                                                            cfg=env.cfg)])
        await env.driver.wait_all(max_idle=30_000)

    # ---- checks -----------------------------------------------------------------------------
    async def expect_clean(self, what, inj_addrs):
        """Nothing injected, counted, logged or raised since the reset; the injection
        registers read 0."""
        env = self.env
        csr = env.csr
        for addr in inj_addrs:
            value = await csr.read(addr)
            if value:
                self.error(f"{what}: injection register 0x{addr:03x} reads 0x{value:08x}, "
                           f"expected 0 (reset with the bus domain)")
        for name, addr in rb.CNT.items():
            value = await csr.read(addr)
            if value:
                self.error(f"{what}: CNT_{name} reads 0x{value:08x}, expected 0")
        par = await csr.read(rb.PAR_CNT)
        if par & 0xFFFF:
            self.error(f"{what}: PAR_CNT reads 0x{par:08x}, expected 0")
        cause = await csr.read(rb.RAS_CAUSE)
        if cause:
            self.error(f"{what}: RAS_CAUSE reads 0x{cause:03x}, expected 0")
        log = await csr.read(rb.ERRLOG_STATUS)
        if log & rb.LOG_VALID:
            head = await csr.read(rb.ERRLOG_HEAD0)
            self.error(f"{what}: the error log holds a record (head word 0x{head:08x})")
        irq = await csr.read(HceRegs.IRQ_STATUS)
        if irq & HceRegs.IRQ_ERR or self.err_irq_rises or int(env.dut.irq_err_o.value):
            self.error(f"{what}: error interrupt: IRQ_STATUS 0x{irq:03x}, irq_err_o rose "
                       f"{self.err_irq_rises} times since the reset")
        by_status = {qm.STATUS_NAMES.get(k, hex(k)): v for k, v in env.cpl_sb.by_status.items()
                     if k != qm.ST_OK}
        if by_status:
            self.error(f"{what}: records other than ST_OK: {by_status}")
