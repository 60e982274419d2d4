"""Partial-strobe writes (WSTRB not all ones) to every writable register, expected from the
register specification.

CSR block microarchitecture ("Decoding"): WSTRB applies byte by byte; a read-write register
keeps the bytes whose strobe is 0, and a write-1 field (IRQ_STATUS clear, IRQ_TEST set, ABORT,
RESTART) sees 0 in a byte whose strobe is 0. The registers and fields are those of the
SystemRDL source (rtl/csr/hce_regs.rdl, read by hce_rdl_map), each write one AXI4-Lite
transaction whose strobes are one of the nine contiguous byte runs other than all four bytes
(the only strobe patterns AxiLiteMaster makes: one byte at each lane, two bytes at lanes 0,
1 and 2, three bytes at lanes 0 and 1).

* Storage: every register with a software-writable read-write field, of the global block,
  the RAS range and every present queue block, in the configuration: for each strobe pattern a
  random full word first, then a random word with that strobe; each plain read-write field
  must read the strobed bytes of the second word and the other bytes of the first (IRQ_ENABLE's
  bits of absent queues read 0). Single-pulse
  fields (CTRL.ABORT, QCTRL.RESTART, RAS_CTRL's clears, PERF_CTRL.CLEAR) and the injection
  registers' ARM and DONE are written 0 here (their effects are not part of this check). The
  global CTRL.ENABLE is 0 (after its own check) while the queue registers hold patterns, so
  that no descriptor is fetched, and each queue's SQ_TAIL and SQ_HEAD are left equal.
* IRQ_TEST: 0x1FF with each strobe pattern sets exactly the IRQ_STATUS bits in the strobed
  bytes (CQ in byte 0, ERR in byte 1); IRQ_STATUS then takes 0x1FF with each pattern and clears
  exactly the bits in the strobed bytes.
* ERR_CAUSE (write 1 to clear, bits in byte 0): after a write to a read-only register
  (ERR_CAUSE.DECODE), 0xFF with a strobe that leaves byte 0 out clears nothing, and with byte 0
  strobed it clears the bit.
* QERR.CFG_REFUSED (byte 0): set by a SIZE write while the queue is enabled (SLVERR); a write
  of all ones that leaves byte 0 out keeps it, one with byte 0 clears it.
* CFG_LOCK (lasting until reset, so last): writes of all ones that leave byte 0 out lock
  nothing (CFG_LOCK reads 0 and a SIZE write is accepted), a write of byte 0 alone sets all
  three locks.
* The key range (write-only registers, seen only through a key load and a MAC): each KEY_DATA
  word gets a random full word and then the key's bytes with one strobe run (the runs in turn),
  KEY_LEN a random full word and then the length in byte 0 alone, KEY_POLICY the policy in two
  writes of two bytes, KEY_CMD the LOAD command; the slot must then hold the merge of each
  word's two writes (its strobed bytes from the key, the others from the random word) cut to
  the length: HMAC-SHA-256 and KMAC128 jobs on it must give the libraries' MACs under that key
  (the queue model and the digest scoreboard). This runs before CFG_LOCK.KEY_CSR is set.
"""

import hce_key_model as km
import hce_queue_model as qm
from hce_csr_agent import PROT_DRIVER
from hce_key_test_base import HceKeyTestBase
from hce_rdl_map import HceRdlMap
from hce_tb_regs import HceRegs as R

# (first lane, bytes) of every contiguous strobe run other than the full word.
STROBES = [(lane, count) for lane in range(4) for count in range(1, 5 - lane)
           if (lane, count) != (0, 4)]
ERR_CAUSE = 0x030
KEY_RANGE = range(0x200, 0x300)
# Fields written 0 in the storage check: single-pulse fields and the injection registers'
# ARM (a write with ARM = 1 arms an injection) and DONE (write 1 to clear).
_ZEROED = ("ARM", "DONE")


def lane_mask(lane, count):
    return ((1 << (8 * count)) - 1) << (8 * lane)


ALL_MODES = km.policy_word(qm.SHA2_MODES, qm.KMAC_MODES)


class HceCsrStrobesTest(HceKeyTestBase):
    """Byte strobes on every writable register, from the SystemRDL source."""

    max_cycles = 400_000

    def _expect(self, what, got, exp):
        if got != exp:
            self.env.driver.errors.append(f"{self.get_type_name()}: {what}: 0x{got:08x}, "
                                          f"expected 0x{exp:08x}")

    async def _write_lanes(self, addr, value, lane, count):
        """One AXI4-Lite write of bytes lane .. lane + count - 1 of value; returns BRESP."""
        data = int(value & 0xFFFF_FFFF).to_bytes(4, "little")[lane:lane + count]
        resp = await self.env.csr.master.write(addr + lane, data, prot=PROT_DRIVER)
        return int(resp.resp)

    def _present(self, reg):
        cfg = self.env.cfg
        if reg.queue is not None:
            return reg.queue < cfg.num_queues
        if reg.path.startswith("RAS.INJ_PAR["):
            return int(reg.path.split("[")[1].split("]")[0]) < cfg.num_cores
        return True

    def _storage_regs(self):
        regs = []
        for reg in self.rdl.regs:
            if reg.addr in KEY_RANGE or reg.name == "CFG_LOCK" or not self._present(reg):
                continue
            if any(f.plain_rw for f in reg.fields):
                regs.append(reg)
        return regs

    async def _check_storage(self, reg):
        """For each strobe run: old word, then new word with the run; every plain read-write
        field reads the merge."""
        rng = self.env.rng
        csr = self.env.csr
        rw = sum(f.mask for f in reg.fields if f.plain_rw and f.name not in _ZEROED)
        if reg.name == "IRQ_ENABLE":
            # The interrupt bits of absent queues do not exist (read 0).
            rw &= ~(0xFF & ~((1 << self.env.cfg.num_queues) - 1))
        keep = sum(f.reset << f.lsb for f in reg.fields if f.readable and not f.plain_rw
                   and not f.hw_writes)
        hw = sum(f.mask for f in reg.fields if f.hw_writes and not f.plain_rw)
        for lane, count in STROBES:
            old = rng.getrandbits(32) & rw
            new = rng.getrandbits(32) & rw
            await csr.write(reg.addr, old)
            resp = await self._write_lanes(reg.addr, new, lane, count)
            self._expect(f"{reg.path} write response, strobes {lane}+{count}", resp, 0)
            mask = lane_mask(lane, count)
            want = (new & mask) | (old & ~mask & rw) | keep
            got = await csr.read(reg.addr)
            self._expect(f"{reg.path} after 0x{old:08x} then 0x{new:08x} with bytes "
                         f"{lane} to {lane + count - 1}", got & ~hw, want & ~hw)
        await csr.write(reg.addr, reg.reset_value() & rw)

    async def _check_irq(self):
        csr = self.env.csr
        nq = self.env.cfg.num_queues
        present = ((1 << nq) - 1) | R.IRQ_ERR
        await csr.write(R.IRQ_ENABLE, 0)
        for lane, count in STROBES:
            mask = lane_mask(lane, count)
            await csr.write(R.IRQ_STATUS, 0x1FF)
            self._expect("IRQ_STATUS cleared", await csr.read(R.IRQ_STATUS), 0)
            self._expect(f"IRQ_TEST write response, bytes {lane}+{count}",
                         await self._write_lanes(R.IRQ_TEST, 0x1FF, lane, count), 0)
            self._expect(f"IRQ_STATUS after IRQ_TEST 0x1FF with bytes {lane} to "
                         f"{lane + count - 1}", await csr.read(R.IRQ_STATUS), present & mask)
            await csr.write(R.IRQ_TEST, 0x1FF)
            self._expect(f"IRQ_STATUS write response, bytes {lane}+{count}",
                         await self._write_lanes(R.IRQ_STATUS, 0x1FF, lane, count), 0)
            self._expect(f"IRQ_STATUS after a clear of 0x1FF with bytes {lane} to "
                         f"{lane + count - 1}", await csr.read(R.IRQ_STATUS), present & ~mask)
        await csr.write(R.IRQ_STATUS, 0x1FF)

    async def _check_err_cause(self):
        csr = self.env.csr
        decode = 1 << 3
        version = self.rdl.reg("VERSION").addr
        for lane, count in STROBES:
            await csr.write(ERR_CAUSE, 0xFF)
            self._expect("write to VERSION (read-only) response",
                         await csr.raw_write(version, 0), 2)
            before = await csr.read(ERR_CAUSE)
            self._expect("ERR_CAUSE.DECODE after a write to VERSION", before & decode, decode)
            await self._write_lanes(ERR_CAUSE, 0xFF, lane, count)
            want = 0 if lane == 0 else before
            self._expect(f"ERR_CAUSE after a clear of 0xFF with bytes {lane} to "
                         f"{lane + count - 1}", await csr.read(ERR_CAUSE), want)
        await csr.write(ERR_CAUSE, 0xFF)

    async def _check_qerr(self, q):
        csr = self.env.csr
        qerr = self.rdl.reg(f"QUEUE[{q}].QERR").addr
        refused = 1 << 1
        for lane, count in STROBES:
            await csr.qwrite(q, R.QCTRL, R.qctrl_value(True, False))
            self._expect(f"q{q} SIZE write while enabled response",
                         await csr.raw_write(R.q(q, R.SIZE), 0x0404), 2)
            await csr.qwrite(q, R.QCTRL, 0)
            before = await csr.read(qerr)
            self._expect(f"q{q} QERR.CFG_REFUSED after a refused SIZE write", before & refused,
                         refused)
            await self._write_lanes(qerr, 0xFFFF_FFFF, lane, count)
            want = before & ~refused if lane == 0 else before
            self._expect(f"q{q} QERR after a clear with bytes {lane} to {lane + count - 1}",
                         await csr.read(qerr), want)
        await csr.write(qerr, 0xFFFF_FFFF)
        await csr.write(ERR_CAUSE, 0xFF)

    async def _check_key_csr(self):
        env = self.env
        rng = env.rng
        csr = env.csr
        self.start_keys()
        slot = rng.randrange(env.cfg.num_keys)
        length = rng.randint(33, 64)
        key = rng.randbytes(64)
        merged = bytearray()
        for i in range(km.KEY_CSR_WORDS):
            old = rng.getrandbits(32)
            new = int.from_bytes(key[4 * i:4 * i + 4], "little")
            lane, count = STROBES[i % len(STROBES)]
            await csr.write(km.KEY_DATA0 + 4 * i, old)
            self._expect(f"KEY_DATA[{i}] write response, bytes {lane}+{count}",
                         await self._write_lanes(km.KEY_DATA0 + 4 * i, new, lane, count), 0)
            mask = lane_mask(lane, count)
            merged += ((new & mask) | (old & ~mask)).to_bytes(4, "little")
        await csr.write(km.KEY_LEN, rng.getrandbits(32))
        self._expect("KEY_LEN write response, byte 0",
                     await self._write_lanes(km.KEY_LEN, length, 0, 1), 0)
        await csr.write(km.KEY_POLICY, rng.getrandbits(32))
        await self._write_lanes(km.KEY_POLICY, ALL_MODES, 0, 2)
        await self._write_lanes(km.KEY_POLICY, ALL_MODES, 2, 2)
        self._expect("KEY_CMD LOAD response", await self.key_csr.command(km.KEY_OP_LOAD, slot),
                     0)
        status = await self.key_csr.wait_idle()
        await csr.write(km.KEY_STATUS, 0x6)
        self._expect("KEY_STATUS refusal reason after the LOAD", (status >> 4) & 0x7,
                     km.KEY_REF_NONE)
        self.keys_took_effect(slot, bytes(merged[:length]), ALL_MODES)
        await self.setup_queues(queues=[0], sq_log2=2, cq_log2=2)
        jobs = [self.mac_desc(qm.MODE_SHA256, slot, rng.randint(0, 200), 0),
                self.mac_desc(qm.MODE_KMAC128, slot, rng.randint(0, 200), 32)]
        await env.driver.submit(0, jobs)
        await env.driver.wait_all()
        await csr.write(R.CTRL, 0)
        await csr.qwrite(0, R.QCTRL, 0)

    async def _check_lock(self):
        csr = self.env.csr
        lock = self.rdl.reg("CFG_LOCK").addr
        for lane, count in STROBES:
            if lane == 0:
                continue
            self._expect(f"CFG_LOCK write response, bytes {lane}+{count}",
                         await self._write_lanes(lock, 0xFFFF_FFFF, lane, count), 0)
            self._expect(f"CFG_LOCK after all ones with bytes {lane} to {lane + count - 1}",
                         await csr.read(lock), 0)
        self._expect("SIZE write with CFG_LOCK 0", await csr.raw_write(R.q(0, R.SIZE), 0x0404),
                     0)
        await self._write_lanes(lock, 0x7, 0, 1)
        self._expect("CFG_LOCK after 0x7 with byte 0 alone", await csr.read(lock), 0x7)
        self._expect("SIZE write with CFG_LOCK.QCFG", await csr.raw_write(R.q(0, R.SIZE), 0),
                     2)

    async def body(self):
        env = self.env
        self.rdl = HceRdlMap()
        await env.csr.write(R.CTRL, 0)
        regs = self._storage_regs()
        # Global CTRL first (then 0 again), then the other global and RAS registers, then each
        # queue block with its QCTRL last, so that its ENABLE never refuses a SIZE or ring-base
        # write of the check.
        def order(reg):
            if reg.queue is None:
                return (0 if reg.name == "CTRL" else 1, 0, False)
            return (2, reg.queue, reg.name == "CTRL")

        regs.sort(key=order)
        for reg in regs:
            await self._check_storage(reg)
            if reg.queue is None and reg.name == "CTRL":
                await env.csr.write(R.CTRL, 0)
        for q in range(env.cfg.num_queues):
            await env.csr.qwrite(q, R.QCTRL, 0)
            await env.csr.qwrite(q, R.SQ_TAIL, 0)
            await env.csr.qwrite(q, R.SQ_HEAD, 0)
        await self._check_irq()
        await self._check_err_cause()
        for q in range(env.cfg.num_queues):
            await self._check_qerr(q)
        await self._check_key_csr()
        await self._check_lock()
        self.report(f"{self.get_type_name()} ({env.cfg.name}): {len(regs)} registers x "
                    f"{len(STROBES)} strobe runs, IRQ_TEST, IRQ_STATUS, ERR_CAUSE, QERR, "
                    f"the key registers, CFG_LOCK")
