"""Key policy refusals, lock bits, key operation refusals and the CSR periphery's access rules.

Key store microarchitecture ("Policy", "Operations", "CSR path") and the CSR periphery
specification ("Responses", "Access rules", "Configuration locks", "IP identification").
1. Policy: a slot whose policy names only HMAC-SHA-256 and queue 0 runs HMAC-SHA-256 on queue 0
   (ST_OK, output against cryptography); an HMAC-SHA-512 or KMAC256 job on it, and an
   HMAC-SHA-256 job on every other queue, end ST_KEY_POLICY with out_bytes 0 and no output
   byte written; a slot with no mode bit is loaded and never usable.
2. Operation refusals on both paths: a slot index at or above NumKeys (KEY_REF_SLOT), a length
   above 64 (KEY_REF_LENGTH), a KEY_CMD while the previous one is busy is not checked here.
3. Lock: LOAD_LOCK over the port; LOAD over the port and over the CSRs and ZEROIZE over the
   CSRs are refused (KEY_REF_LOCKED) and the key still works; ZEROIZE over the port empties
   the slot, which stays locked, refuses the next LOAD, and answers ST_KEY_EMPTY. LOCK of an
   empty slot over the CSRs (in a configuration of more than two slots, so that one stays
   free for part 4); KEY_SLOT_LOCKED shows the locked slots.
4. CFG_LOCK.KEY_CSR: a KEY_CMD LOAD is then refused with KEY_REF_CSR_OFF and a KEY_DATA write
   answers SLVERR, while the load port still loads.
5. Access rules: a key register write that is not privileged and secure answers SLVERR and
   loads nothing; a QCTRL write that is not privileged and secure and an IRQ_ENABLE write that
   is not privileged answer SLVERR and change nothing, while a privileged non-secure
   IRQ_ENABLE write, an unprivileged doorbell and an unprivileged CTRL read answer OKAY; an
   unmapped offset and a reserved key-range offset answer SLVERR and read 0; a write to IP_ID
   answers SLVERR; IP_ID reads 0x41424845; ERR_CAUSE shows PROT and DECODE, and ERR_ADDR
   holds the first refused access.
"""

from cocotb.triggers import ClockCycles

import hce_queue_model as qm
from hce_tb_regs import HceRegs
import tc_indep_base as ib
from tc_indep_base import HceIndepBase

_DST_FILL = 0x5A


class HceIndepKeyPolicyTest(HceIndepBase):
    """Policy, lock, refusals and access rules."""

    max_cycles = 21_000

    async def body(self):
        env = self.env
        cfg = env.cfg
        rng = env.rng
        self.start()
        await self.setup_queues(sq_log2=4, cq_log2=4)
        await self._access_rules()
        await self._policy()
        await self._refusals()
        await self._lock()
        await self._cfg_lock()
        self.report(f"PERF indep_key_port_transfers {self.port_transfers}")
        self.report(f"{self.get_type_name()} ({cfg.name}): {env.cpl_sb.summary()}")

    async def _expect_refused(self, q, descs, status):
        """Submit descs on queue q expecting `status`, out_bytes 0 and no byte written."""
        env = self.env
        exps = await env.driver.submit(q, descs)
        for exp in exps:
            exp.status = status
            exp.out_bytes = 0
            exp.output = b""
            exp.irq = True
            env.mem.revoke_write(("dst", q, exp.sq_index))
        await env.driver.wait_all()
        for desc in descs:
            n = desc.out_len or qm.DIGEST_BYTES[desc.mode]
            if env.mem.read(desc.dst_addr, n) != bytes([_DST_FILL]) * n:
                self.error(f"{desc.describe()}: refused with status 0x{status:02x} but its "
                           f"output buffer was written")

    async def _policy(self):
        env = self.env
        cfg = env.cfg
        slot = env.rng.randrange(cfg.num_keys)
        key = bytes(env.rng.getrandbits(8) for _ in range(32))
        await self.load_key(slot, key, ib.policy_word([qm.MODE_SHA256], queues=0x01),
                            via_csr=False)
        good = [self.mac_job(qm.MODE_SHA256, slot, env.rng.randint(0, 300)) for _ in range(2)]
        exps = await env.driver.submit(0, good)
        self.note_mac_jobs(0, good, exps)
        await env.driver.wait_all()
        # Mode not in the policy (the queue model checks the mode bits itself).
        await env.driver.submit(0, [self.mac_job(qm.MODE_SHA512, slot, 100),
                                    self.mac_job(qm.MODE_KMAC256, slot, 100, 32)])
        await env.driver.wait_all()
        # Queue not in the policy.
        for q in range(1, cfg.num_queues):
            await self._expect_refused(q, [self.mac_job(qm.MODE_SHA256, slot, 50)],
                                       qm.ST_KEY_POLICY)
        # A parked slot: no mode bit.
        park = (slot + 1) % cfg.num_keys
        await self.load_key(park, key, ib.policy_word([], queues=0xFF), via_csr=True)
        await env.driver.submit(0, [self.mac_job(qm.MODE_SHA256, park, 10)])
        await env.driver.wait_all()
        if self.mac_checked < 2:
            self.error(f"{self.mac_checked} HMAC outputs checked, expected 2")
        for s in (slot, park):
            await self.port_op(ib.KEY_OP_ZEROIZE, s)
            self.forget_key(s)

    async def _refusals(self):
        cfg = self.env.cfg
        for via_csr in (False, True):
            op = self.csr_op if via_csr else self.port_op
            path = "CSR" if via_csr else "port"
            if cfg.num_keys < 16:
                r = await op(ib.KEY_OP_LOAD, cfg.num_keys, b"\x11" * 16, ib.policy_word(
                    [qm.MODE_SHA256]))
                if r != ib.KEY_REF_SLOT:
                    self.error(f"{path}: LOAD of slot {cfg.num_keys} gave reason {r}, "
                               f"expected KEY_REF_SLOT")
            r = await op(ib.KEY_OP_LOAD, 0, b"\x22" * 64, ib.policy_word([qm.MODE_SHA256]),
                         length=65)
            if r != ib.KEY_REF_LENGTH:
                self.error(f"{path}: LOAD of 65 bytes gave reason {r}, expected KEY_REF_LENGTH")
        _, valid = await self.raw_read(ib.KEY_SLOT_VALID)
        if valid & 1:
            self.error("slot 0 valid after a refused load")

    async def _lock(self):
        env = self.env
        cfg = env.cfg
        slot = cfg.num_keys - 1
        key = bytes(env.rng.getrandbits(8) for _ in range(20))
        pol = ib.policy_word([qm.MODE_SHA224])
        r = await self.port_op(ib.KEY_OP_LOAD_LOCK, slot, key, pol)
        if r != ib.KEY_REF_NONE:
            self.error(f"LOAD_LOCK gave reason {r}")
        self.key_bytes[slot] = (key, pol)
        env.model.keys[slot] = (key, pol)
        env.digest_sb.keys[slot] = key
        other = bytes(env.rng.getrandbits(8) for _ in range(20))
        for what, coro in (("port LOAD", self.port_op(ib.KEY_OP_LOAD, slot, other, pol)),
                           ("CSR LOAD", self.csr_op(ib.KEY_OP_LOAD, slot, other, pol)),
                           ("CSR ZEROIZE", self.csr_op(ib.KEY_OP_ZEROIZE, slot))):
            r = await coro
            if r != ib.KEY_REF_LOCKED:
                self.error(f"{what} of a locked slot gave reason {r}, expected KEY_REF_LOCKED")
        jobs = [self.mac_job(qm.MODE_SHA224, slot, env.rng.randint(0, 200)) for _ in range(2)]
        exps = await env.driver.submit(0, jobs)
        self.note_mac_jobs(0, jobs, exps)
        await env.driver.wait_all()
        r = await self.port_op(ib.KEY_OP_ZEROIZE, slot)
        if r != ib.KEY_REF_NONE:
            self.error(f"port ZEROIZE of a locked slot gave reason {r}")
        self.forget_key(slot)
        r = await self.port_op(ib.KEY_OP_LOAD, slot, other, pol)
        if r != ib.KEY_REF_LOCKED:
            self.error(f"LOAD after the port ZEROIZE of a locked slot gave reason {r}")
        await env.driver.submit(0, [self.mac_job(qm.MODE_SHA224, slot, 30)])
        await env.driver.wait_all()
        want = 1 << slot
        if cfg.num_keys > 2:
            # With two slots, slot 0 stays unlocked for the CFG_LOCK part.
            empty = cfg.num_keys - 2
            r = await self.csr_op(ib.KEY_OP_LOCK, empty)
            if r != ib.KEY_REF_NONE:
                self.error(f"CSR LOCK of an empty slot gave reason {r}")
            want |= 1 << empty
        _, locked = await self.raw_read(ib.KEY_SLOT_LOCKED)
        if locked & 0xFFFF != want:
            self.error(f"KEY_SLOT_LOCKED 0x{locked:04x}, expected 0x{want:04x}")
        _, valid = await self.raw_read(ib.KEY_SLOT_VALID)
        if valid & want:
            self.error(f"KEY_SLOT_VALID 0x{valid:04x}: a locked empty slot shows a key")

    async def _cfg_lock(self):
        env = self.env
        resp = await self.raw_write(ib.CFG_LOCK, 1 << 1)
        self.key_csr_locked = True
        if resp != ib.RESP_OKAY:
            self.error(f"CFG_LOCK write answered {resp}")
        resp = await self.raw_write(ib.KEY_DATA0, 0x12345678)
        if resp != ib.RESP_SLVERR:
            self.error(f"KEY_DATA write under CFG_LOCK.KEY_CSR answered {resp}, expected SLVERR")
        r = await self.csr_op(ib.KEY_OP_LOAD, 0, b"\x33" * 16, ib.policy_word([qm.MODE_SHA256]))
        if r != ib.KEY_REF_CSR_OFF:
            self.error(f"CSR LOAD under CFG_LOCK.KEY_CSR gave reason {r}, expected CSR_OFF")
        key = bytes(env.rng.getrandbits(8) for _ in range(33))
        await self.load_key(0, key, ib.policy_word([qm.MODE_SHA384]), via_csr=False)
        jobs = [self.mac_job(qm.MODE_SHA384, 0, 500)]
        exps = await env.driver.submit(0, jobs)
        self.note_mac_jobs(0, jobs, exps)
        await env.driver.wait_all()
        r = await self.csr_op(ib.KEY_OP_ZEROIZE, 0)
        if r != ib.KEY_REF_NONE:
            self.error(f"CSR ZEROIZE under CFG_LOCK.KEY_CSR gave reason {r}; it stays open")
        self.forget_key(0)
        _, lock = await self.raw_read(ib.CFG_LOCK)
        await self.raw_write(ib.CFG_LOCK, 0)
        _, lock2 = await self.raw_read(ib.CFG_LOCK)
        if lock & 7 != 2 or lock2 & 7 != 2:
            self.error(f"CFG_LOCK read 0x{lock:x}, then 0x{lock2:x} after writing 0; "
                       f"expected 0x2 both times")
        await env.driver.check_and_clear_irqs()

    async def _access_rules(self):
        env = self.env
        _, cause0 = await self.raw_read(ib.ERR_CAUSE)
        await self.raw_write(ib.ERR_CAUSE, 0xFF)
        # Key registers refused by the access rule: SLVERR and no effect.
        for prot in (ib.PROT_PRIV_NONSEC, ib.PROT_USER_SEC, ib.PROT_USER_NONSEC):
            for addr in (ib.KEY_DATA0, ib.KEY_LEN, ib.KEY_POLICY, ib.KEY_CMD):
                resp = await self.raw_write(addr, 0x0000_0001 if addr == ib.KEY_CMD else 0x40,
                                            prot)
                if resp != ib.RESP_SLVERR:
                    self.error(f"key register 0x{addr:03x} write with AxPROT {prot:03b} "
                               f"answered {resp}, expected SLVERR")
        # Queue configuration (PRIV_SEC writes), IRQ_ENABLE (PRIV writes), doorbells (ANY),
        # reads of CTRL (ANY): each written with the value it holds, so nothing changes.
        q = env.rng.randrange(env.cfg.num_queues)
        _, qctrl = await self.raw_read(HceRegs.q(q, HceRegs.QCTRL), ib.PROT_USER_NONSEC)
        _, irq_en = await self.raw_read(HceRegs.IRQ_ENABLE, ib.PROT_USER_NONSEC)
        rules = [(HceRegs.q(q, HceRegs.QCTRL), qctrl, ib.PROT_PRIV_NONSEC, ib.RESP_SLVERR),
                 (HceRegs.q(q, HceRegs.QCTRL), qctrl ^ 0xFF00, ib.PROT_USER_SEC, ib.RESP_SLVERR),
                 (HceRegs.IRQ_ENABLE, 0, ib.PROT_USER_SEC, ib.RESP_SLVERR),
                 (HceRegs.IRQ_ENABLE, irq_en, ib.PROT_PRIV_NONSEC, ib.RESP_OKAY),
                 (HceRegs.q(q, HceRegs.SQ_TAIL), 0, ib.PROT_USER_NONSEC, ib.RESP_OKAY)]
        for addr, value, prot, want in rules:
            resp = await self.raw_write(addr, value, prot)
            if resp != want:
                self.error(f"write 0x{addr:03x} = 0x{value:x} with AxPROT {prot:03b} answered "
                           f"{resp}, expected {want}")
        _, qctrl2 = await self.raw_read(HceRegs.q(q, HceRegs.QCTRL), ib.PROT_USER_NONSEC)
        _, irq_en2 = await self.raw_read(HceRegs.IRQ_ENABLE, ib.PROT_USER_NONSEC)
        resp, _ = await self.raw_read(HceRegs.CTRL, ib.PROT_USER_NONSEC)
        if qctrl2 != qctrl or irq_en2 != irq_en or resp != ib.RESP_OKAY:
            self.error(f"refused writes changed QCTRL 0x{qctrl:x} -> 0x{qctrl2:x} or IRQ_ENABLE "
                       f"0x{irq_en:x} -> 0x{irq_en2:x}, or a CTRL read answered {resp}")
        await ClockCycles(env.clk, 200)
        _, st = await self.raw_read(ib.KEY_STATUS)
        _, valid = await self.raw_read(ib.KEY_SLOT_VALID)
        if st & (ib.KEY_STATUS_BUSY | ib.KEY_STATUS_DONE | ib.KEY_STATUS_REFUSED) or valid:
            self.error(f"refused KEY_CMD writes started an operation: KEY_STATUS 0x{st:x}, "
                       f"KEY_SLOT_VALID 0x{valid:x}")
        _, cause = await self.raw_read(ib.ERR_CAUSE)
        if not cause & (1 << 4):
            self.error(f"ERR_CAUSE 0x{cause:02x} without PROT after refused accesses")
        _, eaddr = await self.raw_read(ib.ERR_ADDR)
        want = (1 << 31) | (1 << 12) | (ib.PROT_PRIV_NONSEC << 13) | ib.KEY_DATA0
        if eaddr != want:
            self.error(f"ERR_ADDR 0x{eaddr:08x}, expected 0x{want:08x} (first refused access)")
        await self.raw_write(ib.ERR_CAUSE, 0xFF)
        # Unmapped and reserved offsets, a read-only register.
        for addr in (0x040, 0x0FC, 0x258, 0x2FC, 0x304, 0x3E0, 0x400 + 0x40 * 7 + 0x38):
            resp, data = await self.raw_read(addr)
            if resp != ib.RESP_SLVERR or data != 0:
                self.error(f"read of reserved offset 0x{addr:03x}: response {resp} 0x{data:x}")
        resp = await self.raw_write(ib.IP_ID, 0)
        if resp != ib.RESP_SLVERR:
            self.error(f"write to IP_ID answered {resp}, expected SLVERR")
        resp, ip = await self.raw_read(ib.IP_ID, ib.PROT_USER_NONSEC)
        if resp != ib.RESP_OKAY or ip != ib.IP_ID_VALUE:
            self.error(f"IP_ID read {resp} 0x{ip:08x}, expected OKAY 0x{ib.IP_ID_VALUE:08x}")
        _, cause = await self.raw_read(ib.ERR_CAUSE)
        if not cause & (1 << 3):
            self.error(f"ERR_CAUSE 0x{cause:02x} without DECODE after unmapped accesses")
        await self.raw_write(ib.ERR_CAUSE, 0xFF)
        # Clear what the refused accesses set in IRQ_STATUS.ERR.
        env.driver.err_seen = True
        await env.driver.check_and_clear_irqs()
