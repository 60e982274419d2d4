"""Base of the independent key, RAS and isolation tests: raw CSR access with a chosen AxPROT,
the key load port and the key CSR path, and expected MACs from the libraries alone.

Written from the key store microarchitecture ("Load port", "CSR path", "Operations"), the CSR
periphery specification ("Responses", "Access rules") and the programming model. Nothing here
reads a signal below hce_top's ports. Expected MACs come from cryptography (HMAC, FIPS 198-1),
pycryptodome (KMAC with keys of 16 bytes and more and tags of 8 bytes and more) and the openssl
command line (KMAC and KMACXOF with keys of 4 bytes and more; NIST SP 800-185 section 4.3);
where none of them covers a case, expected_mac() returns None and the caller must not choose
that case.
"""

from cocotb.triggers import ClockCycles, RisingEdge
from cocotbext.axi import AxiProt

import hce_hash_model as hm
import hce_key_model as km
import hce_queue_model as qm
from hce_test_base import HceBaseTest

# AxPROT values (AMBA AXI, "Access permissions"): bit 0 privileged, bit 1 non-secure.
PROT_PRIV_SEC = 0b001
PROT_PRIV_NONSEC = 0b011
PROT_USER_SEC = 0b000
PROT_USER_NONSEC = 0b010
RESP_OKAY = 0
RESP_SLVERR = 2

# Key range and key operations (key store microarchitecture, "CSR path", "Operations"): the
# key store model's encodings.
KEY_DATA0 = km.KEY_DATA0
KEY_LEN = km.KEY_LEN
KEY_POLICY = km.KEY_POLICY
KEY_CMD = km.KEY_CMD
KEY_STATUS = km.KEY_STATUS
KEY_SLOT_VALID = km.KEY_SLOT_VALID
KEY_SLOT_LOCKED = km.KEY_SLOT_LOCKED
KEY_STATUS_BUSY = 1 << 0
KEY_STATUS_DONE = 1 << 1
KEY_STATUS_REFUSED = 1 << 2
# Periphery registers (CSR periphery specification, "Planned registers").
IP_ID = 0x018
IP_ID_VALUE = 0x41424845
ERR_CAUSE = 0x030
ERR_ADDR = 0x038
CFG_LOCK = 0x03C
IRQ_COAL = 0x34          # queue block offset
COAL_CTRL = 0x02C

KEY_OP_LOAD = km.KEY_OP_LOAD
KEY_OP_LOAD_LOCK = km.KEY_OP_LOAD_LOCK
KEY_OP_ZEROIZE = km.KEY_OP_ZEROIZE
KEY_OP_LOCK = km.KEY_OP_LOCK
KEY_REF_NONE = km.KEY_REF_NONE
KEY_REF_LOCKED = km.KEY_REF_LOCKED
KEY_REF_SLOT = km.KEY_REF_SLOT
KEY_REF_LENGTH = km.KEY_REF_LENGTH
KEY_REF_BUSY = km.KEY_REF_BUSY
KEY_REF_CSR_OFF = km.KEY_REF_CSR_OFF

_HMAC_HASH = {qm.MODE_SHA224: "SHA224", qm.MODE_SHA256: "SHA256", qm.MODE_SHA384: "SHA384",
              qm.MODE_SHA512: "SHA512", qm.MODE_SHA512_224: "SHA512_224",
              qm.MODE_SHA512_256: "SHA512_256"}
_KMAC = {qm.MODE_KMAC128: (128, False), qm.MODE_KMAC256: (256, False),
         qm.MODE_KMACXOF128: (128, True), qm.MODE_KMACXOF256: (256, True)}
_KMAC_DEFAULT_LEN = {128: 32, 256: 64}


def policy_word(modes, queues=0xFF):
    """Policy word (key store microarchitecture, "Policy"): bit m for mode_e m, bits 31:24
    the queues."""
    word = (queues & 0xFF) << 24
    for m in modes:
        word |= 1 << m
    return word


def expected_mac(mode, key, msg, out_len, s_str=b""):
    """The MAC from an outside library, or None where no library covers the case."""
    if mode in _HMAC_HASH:
        from cryptography.hazmat.primitives import hashes, hmac
        h = hmac.HMAC(bytes(key), getattr(hashes, _HMAC_HASH[mode])())
        h.update(bytes(msg))
        d = h.finalize()
        return d[:out_len or len(d)]
    bits, xof = _KMAC[mode]
    n = out_len or _KMAC_DEFAULT_LEN[bits]
    if not xof and len(key) >= 16 and n >= 8 and (bits == 128 or len(key) >= 32):
        from Crypto.Hash import KMAC128, KMAC256
        mod = KMAC128 if bits == 128 else KMAC256
        return mod.new(key=bytes(key), data=bytes(msg), mac_len=n, custom=bytes(s_str)).digest()
    if len(key) < hm.OPENSSL_KMAC_MIN_KEY:
        return None
    # The openssl command line (its caller in the hash model runs `openssl mac`, nothing of
    # the model's own sponge).
    return hm.openssl_kmac(bits, key, msg, n, s_str, xof)


class HceIndepBase(HceBaseTest):
    """Raw CSR access, key operations over both paths and an output check of its own."""

    def start(self):
        env = self.env
        env.model.keys = {}
        self.key_bytes = {}
        self.mac_checked = 0
        self.port_transfers = 0
        self.key_csr_locked = False   # CFG_LOCK.KEY_CSR: KEY_DATA writes answer SLVERR
        env.driver.record_listeners.append(self._check_mac_output)

    # ---- raw CSR access with a chosen AxPROT -------------------------------------------------
    async def raw_write(self, addr, value, prot=PROT_PRIV_SEC):
        resp = await self.env.csr.master.write(addr, int(value & 0xFFFFFFFF).to_bytes(4, "little"),
                                               prot=AxiProt(prot))
        return int(resp.resp)

    async def raw_read(self, addr, prot=PROT_PRIV_SEC):
        resp = await self.env.csr.master.read(addr, 4, prot=AxiProt(prot))
        return int(resp.resp), int.from_bytes(resp.data, "little")

    def error(self, text):
        self.env.driver.errors.append(f"{self.get_type_name()}: {text}")

    # ---- the key load port (key store microarchitecture, "Load port") ------------------------
    def _done_reason(self):
        dut = self.env.dut
        for name in ("key_done_reason_o", "key_done_code_o"):
            if hasattr(dut, name):
                return int(getattr(dut, name).value)
        raise RuntimeError("hce_top has no key_done_reason_o port")

    async def port_op(self, op, slot, key=b"", policy=0, length=None, max_cycles=200_000):
        """One operation over the load port; returns its done report's reason."""
        dut = self.env.dut
        clk = self.env.clk
        dut.key_op_i.value = op
        dut.key_slot_i.value = slot
        dut.key_data_i.value = int.from_bytes(bytes(key)[:64].ljust(64, b"\0"), "little")
        dut.key_len_i.value = len(key) if length is None else length
        dut.key_policy_i.value = policy
        dut.key_valid_i.value = 1
        for _ in range(2000):
            await RisingEdge(clk)
            if int(dut.key_ready_o.value):
                break
        else:
            raise RuntimeError("key port: key_ready_o not seen in 2000 aclk cycles")
        self.port_transfers += 1
        dut.key_valid_i.value = 0
        dut.key_data_i.value = 0
        dut.key_len_i.value = 0
        dut.key_policy_i.value = 0
        for _ in range(max_cycles):
            if int(dut.key_done_o.value):
                slot_back = int(dut.key_done_slot_o.value)
                reason = self._done_reason()
                if slot_back != slot & 0xF:
                    self.error(f"key port: done report for slot {slot_back}, sent {slot}")
                await RisingEdge(clk)
                return reason
            await RisingEdge(clk)
        raise RuntimeError(f"key port: no done report in {max_cycles} aclk cycles")

    # ---- the key CSR path (key store microarchitecture, "CSR path") --------------------------
    async def csr_op(self, op, slot, key=b"", policy=0, length=None, max_polls=2000):
        """One operation over the key registers; returns the reason of KEY_STATUS."""
        if op in (KEY_OP_LOAD, KEY_OP_LOAD_LOCK):
            raw = bytes(key).ljust(64, b"\0")
            for i in range(16):
                resp = await self.raw_write(KEY_DATA0 + 4 * i,
                                            int.from_bytes(raw[4 * i:4 * i + 4], "little"))
                if resp != (RESP_SLVERR if self.key_csr_locked else RESP_OKAY):
                    self.error(f"KEY_DATA[{i}] write answered {resp} (CFG_LOCK.KEY_CSR "
                               f"{int(self.key_csr_locked)})")
            await self.raw_write(KEY_LEN, len(key) if length is None else length)
            await self.raw_write(KEY_POLICY, policy)
        resp = await self.raw_write(KEY_CMD, (slot & 0xF) | ((op & 3) << 8))
        if resp != RESP_OKAY:
            return KEY_REF_BUSY
        for _ in range(max_polls):
            _, st = await self.raw_read(KEY_STATUS)
            if not st & KEY_STATUS_BUSY and st & (KEY_STATUS_DONE | KEY_STATUS_REFUSED):
                await self.raw_write(KEY_STATUS, KEY_STATUS_DONE | KEY_STATUS_REFUSED)
                if (st >> 8) & 0xF != slot & 0xF:
                    self.error(f"KEY_STATUS.SLOT {(st >> 8) & 0xF}, sent {slot}")
                reason = (st >> 4) & 7
                if bool(st & KEY_STATUS_REFUSED) != (reason != KEY_REF_NONE):
                    self.error(f"KEY_STATUS 0x{st:x}: REFUSED and REASON disagree")
                return reason
            await ClockCycles(self.env.clk, 8)
        raise RuntimeError("KEY_STATUS: operation not done")

    async def load_key(self, slot, key, policy, via_csr):
        op = self.csr_op if via_csr else self.port_op
        reason = await op(KEY_OP_LOAD, slot, key, policy)
        if reason != KEY_REF_NONE:
            self.error(f"load of slot {slot} over the {'CSRs' if via_csr else 'port'} "
                       f"refused with reason {reason}")
        self.key_bytes[slot] = (bytes(key), policy)
        self.env.model.keys[slot] = (bytes(key), policy)
        self.env.digest_sb.keys[slot] = bytes(key)

    def forget_key(self, slot):
        self.key_bytes.pop(slot, None)
        self.env.model.keys.pop(slot, None)
        self.env.digest_sb.keys.pop(slot, None)

    # ---- MAC job builder and the output check ------------------------------------------------
    def mac_job(self, mode, slot, msg_len, out_len=0, s_len=0):
        return self.env.gen.hash_job(mode, msg_len, out_len, opcode=qm.OP_MAC, s_len=s_len,
                                     key_slot=slot)

    def _check_mac_output(self, q, rec, cycle):
        """Every ST_OK record of an OP_MAC job: the output buffer against the libraries."""
        if rec.status != qm.ST_OK or rec.opcode != qm.OP_MAC:
            return
        job = getattr(self, "mac_jobs", {}).get((q, rec.sq_index))
        if job is None:
            return
        desc, key, msg, s_str = job
        exp = expected_mac(desc.mode, key, msg, desc.out_len, s_str)
        if exp is None:
            return
        got = self.env.mem.read(desc.dst_addr, len(exp))
        if got != exp or rec.out_bytes != len(exp):
            self.error(f"q={q} sq_index={rec.sq_index} {desc.describe()} key {key.hex()}: "
                       f"output {got.hex()} ({rec.out_bytes} bytes), library gives {exp.hex()}")
        self.mac_checked += 1

    def note_mac_jobs(self, q, descs, exps):
        """Keep the key and message of each submitted MAC job for the output check."""
        if not hasattr(self, "mac_jobs"):
            self.mac_jobs = {}
        mem = self.env.mem
        for desc, exp in zip(descs, exps):
            if desc.opcode != qm.OP_MAC or desc.key_slot not in self.key_bytes:
                continue
            msg = mem.read(desc.src_addr, desc.src_len) if desc.src_len else b""
            s_str = mem.read(desc.cust_addr, desc.s_len) if desc.mode in _KMAC and desc.s_len \
                else b""
            self.mac_jobs[(q, exp.sq_index)] = (desc, self.key_bytes[desc.key_slot][0], msg,
                                                s_str)
