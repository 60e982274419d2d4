"""Rounds of a MAC job whose identity an earlier job's record, not yet written, also carries.

The rounds form of HceKeyIdentReuseTest (key store microarchitecture, "Users" and
"Operations"; the queue manager's job window). Queue 0 has a submission ring of two entries,
so every descriptor reuses the identity (queue, sq_index) of the one two before it. Each of
ROUNDS rounds draws a write response latency (every burst's response that many aclk cycles
after its last W beat) and writes three descriptors at the next ring positions:

1. P: a SHA-256 hash of 0 to 200 bytes, or an HMAC-SHA-256 job with key slot 0.
2. X: an OP_NOP or a SHA3-256 hash of 0 to 100 bytes.
3. A: an HMAC-SHA-256 job of 0 to 300 bytes with key slot 0, at P's ring position: it is
   handed on once P has completed, and runs while P's record may still wait for its write
   response.

When A's MAC is in memory, slot 0 is zeroized over the load port; every job of the round that
used the key (P where it is a MAC job, and A) must have its record in memory before the
zeroization's key_done_o. The slot is then loaded with a new key for the next round. Software
writes the ring and consumes the completion ring directly (phase bit, CQ_HEAD); every digest
and MAC is checked against hashlib and hmac, every record's status, tag and out_bytes.
"""

import hashlib
import hmac

from cocotb.triggers import ClockCycles

import hce_key_model as km
import hce_queue_model as qm
from hce_key_test_base import HceKeyTestBase
from hce_tb_clock import HceTbClock
from hce_tb_regs import HceRegs

SLOT = 0
DST_FILL = 0x5A
SQ_LOG2 = 1
CQ_LOG2 = 3
ROUNDS = 6
WRITE_RESP = (300, 1200, 3000)  # write response latencies a round draws from


class HceKeyIdentReuseRoundsTest(HceKeyTestBase):
    """Rounds of identity reuse with slow record writes and a zeroization after each MAC."""

    max_cycles = 250_000

    async def _head_is(self, value, limit=40_000):
        env = self.env
        for _ in range(limit // 8):
            if await env.csr.qread(0, HceRegs.SQ_HEAD) == value:
                return
            await ClockCycles(env.clk, 8)
        raise AssertionError(f"SQ_HEAD of queue 0 did not reach {value}")

    def _take_records(self):
        """Records of the completion ring in slot order, by their phase."""
        env = self.env
        size = 1 << CQ_LOG2
        while True:
            slot = self.consumed % size
            rec = qm.HceCompletion.unpack(env.mem.read(self.cq_base + qm.CPL_BYTES * slot,
                                                       qm.CPL_BYTES))
            if (rec.phase & 1) != 1 - ((self.consumed // size) & 1):
                return
            self.consumed += 1
            self.seen[rec.tag] = (rec, HceTbClock.cycle())

    async def _until(self, what, cond, limit=60_000):
        for _ in range(limit // 4):
            self._take_records()
            if cond():
                return HceTbClock.cycle()
            await ClockCycles(self.env.clk, 4)
        raise AssertionError(f"{what} not seen within {limit} aclk cycles")

    async def body(self):
        env = self.env
        rng = env.rng
        name = self.get_type_name()
        errors = env.driver.errors
        mem = env.mem
        csr = env.csr
        self.start_keys()
        await env.driver.init_global()
        sq_base = mem.alloc(qm.DESC_BYTES << SQ_LOG2, align=4096, offset=0, fill=0)
        self.cq_base = mem.alloc(qm.CPL_BYTES << CQ_LOG2, align=4096, offset=0, fill=0)
        self.consumed = 0
        self.seen = {}
        mem.allow_write(("cq", 0), self.cq_base, qm.CPL_BYTES << CQ_LOG2, "q0 ring")
        await csr.qwrite(0, HceRegs.QCTRL, 0)
        await csr.qwrite(0, HceRegs.SQ_BASE_LO, sq_base & 0xFFFFFFFF)
        await csr.qwrite(0, HceRegs.SQ_BASE_HI, sq_base >> 32)
        await csr.qwrite(0, HceRegs.CQ_BASE_LO, self.cq_base & 0xFFFFFFFF)
        await csr.qwrite(0, HceRegs.CQ_BASE_HI, self.cq_base >> 32)
        await csr.qwrite(0, HceRegs.SIZE, HceRegs.size_value(SQ_LOG2, CQ_LOG2))
        await csr.qwrite(0, HceRegs.SQ_HEAD, 0)
        await csr.qwrite(0, HceRegs.SQ_TAIL, 0)
        await csr.qwrite(0, HceRegs.CQ_HEAD, 0)
        await csr.qwrite(0, HceRegs.QCTRL, HceRegs.qctrl_value(True, False, 1))
        policy = km.policy_word((qm.MODE_SHA256,), ())
        tail = 0
        tag = 0x100
        late = 0
        for rnd in range(ROUNDS):
            key = bytes(rng.getrandbits(8) for _ in range(rng.randint(1, 64)))
            self.expect(f"round {rnd} load", await self.load(SLOT, key, policy), 0)
            env.set_latency(write_resp=(rng.choice(WRITE_RESP),) * 2)
            p_mac = rng.random() < 0.5
            if p_mac:
                p = env.gen.hash_job(qm.MODE_SHA256, rng.randint(0, 200), opcode=qm.OP_MAC,
                                     key_slot=SLOT)
            else:
                p = env.gen.hash_job(qm.MODE_SHA256, rng.randint(0, 200))
            if rng.random() < 0.5:
                x = qm.HceDescriptor(opcode=qm.OP_NOP, mode=0)
                x.dst_addr = 0
            else:
                x = env.gen.hash_job(qm.MODE_SHA3_256, rng.randint(0, 100))
            a = env.gen.hash_job(qm.MODE_SHA256, rng.randint(0, 300), opcode=qm.OP_MAC,
                                 key_slot=SLOT)
            expect = {}
            for desc in (p, x, a):
                desc.tag = tag
                tag += 1
                if desc.opcode == qm.OP_NOP:
                    expect[desc.tag] = (desc, b"")
                    continue
                msg = mem.read(desc.src_addr, desc.src_len)
                if desc.opcode == qm.OP_MAC:
                    out = hmac.new(key, msg, hashlib.sha256).digest()
                elif desc.mode == qm.MODE_SHA3_256:
                    out = hashlib.sha3_256(msg).digest()
                else:
                    out = hashlib.sha256(msg).digest()
                expect[desc.tag] = (desc, out)
                mem.allow_write(("dst", desc.tag), desc.dst_addr, len(out), f"{desc.tag:#x}")
            start = HceTbClock.cycle()
            for desc in (p, x, a):
                mem.write(sq_base + qm.DESC_BYTES * tail, desc.pack())
                tail = (tail + 1) % (1 << SQ_LOG2)
                await csr.qwrite(0, HceRegs.SQ_TAIL, tail)
                if desc is not a:
                    await self._head_is(tail)
            a_mac = expect[a.tag][1]
            a_out = await self._until(f"round {rnd}: A's MAC",
                                      lambda: mem.read(a.dst_addr, 32) == a_mac)
            self.expect(f"round {rnd} zeroize", await self.zeroize(SLOT), 0)
            done = HceTbClock.cycle()
            self._take_records()
            for desc in (p, a) if p_mac else (a,):
                got = self.seen.get(desc.tag)
                if got is None or got[0].status != qm.ST_OK:
                    late += 1
                    errors.append(f"{name}: round {rnd}: the zeroization's key_done_o came at "
                                  f"aclk cycle {done - start} (A's MAC in memory at "
                                  f"{a_out - start}) without the record of MAC job "
                                  f"{desc.tag:#x}, which used the key "
                                  f"({got and got[0].describe()})")
            await self._until(f"round {rnd}: three records",
                              lambda: all(t in self.seen for t in expect))
            for t, (desc, out) in expect.items():
                rec = self.seen[t][0]
                if rec.status != qm.ST_OK or rec.out_bytes != len(out) or \
                        (out and mem.read(desc.dst_addr, len(out)) != out):
                    errors.append(f"{name}: round {rnd}: record {rec.describe()}: expected "
                                  f"ST_OK, {len(out)} bytes equal to the reference")
                mem.revoke_write(("dst", t))
            await csr.qwrite(0, HceRegs.CQ_HEAD, self.consumed % (1 << CQ_LOG2))
        env.set_latency()
        self.report(f"{name} ({env.cfg.name}): {ROUNDS} rounds, {self.consumed} records, "
                    f"{late} MAC records after the zeroization's done report")
