"""Key store operations and the key registers: refusals, locks, reads of zero.

From the key store microarchitecture ("Operations", "CSR path") and the CSR periphery
specification ("Access rules", "Configuration locks"), with the key model (dv/model/
hce_key_model.py) as the reference for every refusal reason:

* Refusals over the port: a slot index at the configuration's number of slots
  (KEY_REF_SLOT) and a length of 65 (KEY_REF_LENGTH); over the CSRs the same.
* Locks: LOAD_LOCK over the port, then a LOAD over the port and one over the CSRs
  (KEY_REF_LOCKED), a ZEROIZE over the CSRs (KEY_REF_LOCKED), a ZEROIZE over the port (taken:
  the slot is empty and stays locked), a LOAD after it (KEY_REF_LOCKED); LOCK of an empty slot.
  KEY_SLOT_VALID and KEY_SLOT_LOCKED follow; an OP_MAC job on the locked, zeroized slot ends
  with ST_KEY_EMPTY.
* Key registers read 0: KEY_DATA0-15, KEY_LEN, KEY_POLICY and KEY_CMD written with random
  words and read back, privileged and secure (0, OKAY) and under every other AxPROT (0,
  SLVERR); their writes under a refused AxPROT answer SLVERR and change nothing (a following
  load uses only the words written with the right AxPROT).
* KEY_CMD while the CSR path's operation is in flight answers SLVERR with KEY_REF_BUSY.
* CFG_LOCK.KEY_CSR: staging writes answer SLVERR, a LOAD or LOCK command is refused with
  KEY_REF_CSR_OFF, a ZEROIZE stays open. CFG_LOCK is cleared only by a reset of the bus domain,
  so this part comes last and the test ends with a reset.
"""

import hce_key_model as km
import hce_queue_model as qm
from hce_key_test_base import HceKeyTestBase

ALL_MODES = km.policy_word(qm.SHA2_MODES, qm.KMAC_MODES)
KEY_REGS = km.KEY_WRITE_ONLY
ADDR_CFG_LOCK = 0x03C
CFG_LOCK_KEY_CSR = 1 << 1


class HceKeyAdminTest(HceKeyTestBase):
    """Operations, refusals and locks over both paths; the key registers read 0."""

    max_cycles = 20_000

    async def body(self):
        env = self.env
        cfg = env.cfg
        rng = env.rng
        csr = env.csr
        key = env.key
        self.start_keys()
        await self.setup_queues(sq_log2=3, cq_log2=3)
        nk = cfg.num_keys
        ref = km.KeyStoreModel(cfg)

        # Refusals by slot index (the port's slot field has 4 bits) and length, both paths.
        if nk < 16:
            self.expect("port LOAD of slot NumKeys",
                        await key.operate(km.KEY_OP_LOAD, nk, b"k", ALL_MODES),
                        ref.operate(km.KEY_OP_LOAD, nk, b"k", ALL_MODES).reason)
        self.expect("port LOAD of 65 bytes", await key.operate(km.KEY_OP_LOAD, 0, b"\1" * 64,
                                                             ALL_MODES, length=65),
                    km.KEY_REF_LENGTH)
        reason, _ = await self.key_csr.operate(km.KEY_OP_LOAD, 0, b"\2" * 64, ALL_MODES,
                                               length=65)
        self.expect("CSR LOAD of 65 bytes", reason, km.KEY_REF_LENGTH)
        if nk < 16:
            reason, _ = await self.key_csr.operate(km.KEY_OP_ZEROIZE, nk)
            self.expect("CSR ZEROIZE of slot NumKeys", reason, km.KEY_REF_SLOT)

        # Locks.
        s0 = 0
        k0 = self.random_key(32)
        self.expect("port LOAD_LOCK", await self.load(s0, k0, ALL_MODES, lock=True), 0)
        ref.load(s0, k0, ALL_MODES, lock=True)
        for via_csr in (False, True):
            got = await self.load(s0, self.random_key(16), ALL_MODES, via_csr=via_csr)
            self.expect(f"LOAD of a locked slot ({'CSR' if via_csr else 'port'})", got,
                        ref.load(s0, b"x" * 16, ALL_MODES, from_csr=via_csr).reason)
        self.expect("CSR ZEROIZE of a locked slot", await self.zeroize(s0, via_csr=True),
                    ref.zeroize(s0, from_csr=True).reason)
        self.expect("KEY_SLOT_VALID with the locked key", await csr.read(km.KEY_SLOT_VALID),
                    1 << s0)
        self.expect("port ZEROIZE of a locked slot", await self.zeroize(s0), 0)
        ref.zeroize(s0)
        self.expect("LOAD after the revocation", await self.load(s0, k0, ALL_MODES),
                    km.KEY_REF_LOCKED)
        locked = 1 << s0
        if nk > 2:
            s1 = nk - 1
            self.expect("LOCK of an empty slot", await key.lock(s1), ref.lock(s1).reason)
            locked |= 1 << s1
        self.expect("KEY_SLOT_VALID", await csr.read(km.KEY_SLOT_VALID), 0)
        self.expect("KEY_SLOT_LOCKED", await csr.read(km.KEY_SLOT_LOCKED), locked)
        desc = self.mac_desc(qm.MODE_SHA256, s0, 100, 0)
        await env.driver.submit(0, [desc])
        await env.driver.wait_all()

        # Key registers read 0, under every AxPROT; refused writes change nothing.
        words = [rng.getrandbits(32) for _ in KEY_REGS]
        for addr, word in zip(KEY_REGS[:-1], words):      # staging only (no KEY_CMD)
            await csr.write(addr, word)
        for prot in range(8):
            ok = (prot & km.AXPROT_PRIV) and not (prot & km.AXPROT_NONSEC)
            for addr in KEY_REGS:
                data, resp = await csr.raw_read(addr, prot)
                self.expect(f"read of 0x{addr:03x} with AxPROT {prot}", (data, resp),
                            (0, km.RESP_OKAY if ok else km.RESP_SLVERR))
            if not ok:
                resp = await csr.raw_write(km.KEY_DATA0, 0xFFFF_FFFF, prot)
                self.expect(f"KEY_DATA0 write with AxPROT {prot}", resp, km.RESP_SLVERR)
                resp = await csr.raw_write(km.KEY_CMD, (km.KEY_OP_LOCK << 8) | 1, prot)
                self.expect(f"KEY_CMD write with AxPROT {prot}", resp, km.RESP_SLVERR)
        self.expect("KEY_SLOT_LOCKED after refused commands", await csr.read(km.KEY_SLOT_LOCKED),
                    locked)
        # The staged words are those written with the right AxPROT: load them and use them
        # (KEY_CMD writes the command only; the staged key, length and policy stay).
        s2 = 1
        staged = b"".join(w.to_bytes(4, "little") for w in words[:km.KEY_CSR_WORDS])
        await csr.write(km.KEY_LEN, 40)
        await csr.write(km.KEY_POLICY, ALL_MODES)
        resp = await self.key_csr.command(km.KEY_OP_LOAD, s2)
        status = await self.key_csr.wait_idle()
        await csr.write(km.KEY_STATUS, 0x6)
        self.expect("CSR LOAD of the staged words", (resp, (status >> 4) & 7),
                    (km.RESP_OKAY, ref.load(s2, staged[:40], ALL_MODES, from_csr=True).reason))
        self.keys_took_effect(s2, staged[:40], ALL_MODES)
        await env.driver.submit(0, [self.mac_desc(rng.choice(qm.MAC_MODES), s2)])
        await env.driver.wait_all()

        # KEY_CMD while BUSY.
        s3 = 1
        await self.key_csr.stage(self.random_key(8), ALL_MODES)
        first = await self.key_csr.command(km.KEY_OP_ZEROIZE, s3)
        second = await self.key_csr.command(km.KEY_OP_ZEROIZE, s3)
        status = await csr.read(km.KEY_STATUS)
        self.expect("first KEY_CMD", first, km.RESP_OKAY)
        self.expect("KEY_CMD while BUSY", second, km.RESP_SLVERR)
        self.expect("KEY_STATUS.REFUSED and REASON after KEY_CMD while BUSY",
                    (status >> 2) & 1 | ((status >> 4) & 7) << 1, 1 | km.KEY_REF_BUSY << 1)
        await self.key_csr.wait_idle()
        await csr.write(km.KEY_STATUS, 0x6)
        ref.zeroize(s3, from_csr=True)
        self.slot_emptied(s3)

        # CFG_LOCK.KEY_CSR, then a reset of the bus domain clears it.
        await csr.write(ADDR_CFG_LOCK, CFG_LOCK_KEY_CSR)
        self.expect("CFG_LOCK", await csr.read(ADDR_CFG_LOCK), CFG_LOCK_KEY_CSR)
        resp = await csr.raw_write(km.KEY_DATA0, 1)
        self.expect("KEY_DATA0 write under CFG_LOCK.KEY_CSR", resp, km.RESP_SLVERR)
        for op in (km.KEY_OP_LOAD, km.KEY_OP_LOCK):
            await self.key_csr.command(op, s3)
            status = await csr.read(km.KEY_STATUS)
            self.expect(f"KEY_CMD op {op} under CFG_LOCK.KEY_CSR", (status >> 4) & 7,
                        km.KEY_REF_CSR_OFF)
            await csr.write(km.KEY_STATUS, 0x6)
        reason, _ = await self.key_csr.operate(km.KEY_OP_ZEROIZE, s3)
        self.expect("CSR ZEROIZE under CFG_LOCK.KEY_CSR", reason,
                    ref.zeroize(s3, from_csr=True, csr_key_off=True).reason)
        # Refused operations and accesses set ERR_CAUSE.KEY, PROT and LOCKED, each enabled
        # at reset, and so IRQ_STATUS.ERR (CSR periphery specification, "Error causes").
        cause = await csr.read(0x030)
        self.expect("ERR_CAUSE KEY, PROT and LOCKED", cause & 0x70, 0x70)
        env.driver.err_seen = True
        await env.driver.check_and_clear_irqs()
        self.report(f"{self.get_type_name()} ({cfg.name}): {env.cpl_sb.summary()}; key port "
                    f"reports {key.reports}")
        env.driver.forget()
        await env.reset()
        self.expect("CFG_LOCK after the bus reset", await csr.read(ADDR_CFG_LOCK), 0)
        self.expect("KEY_SLOT_LOCKED after reset", await csr.read(km.KEY_SLOT_LOCKED), 0)
