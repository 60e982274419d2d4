"""A retiring register and a record of an earlier job with the same job identity.

Key store microarchitecture ("Users": a job's retiring register holds its slot from the job's
end in the engine until its completion record is written; "Operations": the done report of a
ZEROIZE comes after the records of every job that held the key) and the queue manager's job
window (a descriptor is handed on once the earlier job at the same ring position has completed,
before that job's record is written). Queue 0 has a submission ring of two entries, so the
identity (queue, sq_index) comes back every second descriptor. Every write response comes
WRITE_RESP aclk cycles after the last W beat, so a record is written long after its job has
completed. Directed, one queue:

1. P at ring index 0: SHA-256 of 64 bytes (its record's write response is slow).
2. X at ring index 1: OP_NOP (a record with no engine work).
3. A at ring index 0 again: HMAC-SHA-256 of 64 bytes with key slot 0. It is handed on once P
   has completed, runs and leaves its engine while P's record still waits for its write
   response.

When A's MAC is in memory (A has left its engine; its record waits for the write responses of
its output and of P's record), slot 0 is zeroized over the load port. A used the key, so A's
record must be in memory before the zeroization's key_done_o. Software writes the ring directly
(the driver of the other tests never reuses a slot whose record is outstanding, and the queue
model keys jobs by sq_index); the case checks the three records itself and A's MAC against the
standard library's hmac.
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
WRITE_RESP = 3000  # aclk cycles from the last W beat to the write response


class HceKeyIdentReuseTest(HceKeyTestBase):
    """A MAC job whose identity an earlier job's record, not yet written, also carries."""

    max_cycles = 100_000

    async def _head_is(self, q, value, limit=20_000):
        env = self.env
        for _ in range(limit // 8):
            if await env.csr.qread(q, HceRegs.SQ_HEAD) == value:
                return
            await ClockCycles(env.clk, 8)
        raise AssertionError(f"SQ_HEAD of queue {q} did not reach {value}")

    def _records(self, cq_base):
        recs = {}
        for slot in range(1 << CQ_LOG2):
            rec = qm.HceCompletion.unpack(self.env.mem.read(cq_base + qm.CPL_BYTES * slot,
                                                            qm.CPL_BYTES))
            if rec.phase & 1:
                recs[rec.tag] = rec
        return recs

    async def _until(self, what, cond, limit=60_000):
        for _ in range(limit // 4):
            if cond():
                return HceTbClock.cycle()
            await ClockCycles(self.env.clk, 4)
        raise AssertionError(f"{what} not seen within {limit} aclk cycles")

    async def body(self):
        env = self.env
        name = self.get_type_name()
        errors = env.driver.errors
        mem = env.mem
        csr = env.csr
        q = 0
        self.start_keys()
        await env.driver.init_global()
        sq_base = mem.alloc(qm.DESC_BYTES << SQ_LOG2, align=4096, offset=0, fill=0)
        cq_base = mem.alloc(qm.CPL_BYTES << CQ_LOG2, align=4096, offset=0, fill=0)
        mem.allow_write(("cq", q), cq_base, qm.CPL_BYTES << CQ_LOG2, "q0 ring")
        await csr.qwrite(q, HceRegs.QCTRL, 0)
        await csr.qwrite(q, HceRegs.SQ_BASE_LO, sq_base & 0xFFFFFFFF)
        await csr.qwrite(q, HceRegs.SQ_BASE_HI, sq_base >> 32)
        await csr.qwrite(q, HceRegs.CQ_BASE_LO, cq_base & 0xFFFFFFFF)
        await csr.qwrite(q, HceRegs.CQ_BASE_HI, cq_base >> 32)
        await csr.qwrite(q, HceRegs.SIZE, HceRegs.size_value(SQ_LOG2, CQ_LOG2))
        await csr.qwrite(q, HceRegs.SQ_HEAD, 0)
        await csr.qwrite(q, HceRegs.SQ_TAIL, 0)
        await csr.qwrite(q, HceRegs.CQ_HEAD, 0)
        await csr.qwrite(q, HceRegs.QCTRL, HceRegs.qctrl_value(True, False, 1))

        key = bytes(env.rng.getrandbits(8) for _ in range(32))
        self.expect("load", await self.load(SLOT, key, km.policy_word((qm.MODE_SHA256,), ())),
                    0)
        env.set_latency(write_resp=(WRITE_RESP, WRITE_RESP))

        p = env.gen.hash_job(qm.MODE_SHA256, 64)
        p.tag = 0x1111
        x = qm.HceDescriptor(opcode=qm.OP_NOP, mode=0, tag=0x2222)
        a = env.gen.hash_job(qm.MODE_SHA256, 64, opcode=qm.OP_MAC, key_slot=SLOT)
        a.tag = 0x3333
        mem.allow_write(("dst", "p"), p.dst_addr, 32, "P output")
        mem.allow_write(("dst", "a"), a.dst_addr, 32, "A output")
        start = HceTbClock.cycle()
        for index, desc, tail, head in ((0, p, 1, 1), (1, x, 0, 0), (0, a, 1, None)):
            mem.write(sq_base + qm.DESC_BYTES * index, desc.pack())
            await csr.qwrite(q, HceRegs.SQ_TAIL, tail)
            if head is not None:
                await self._head_is(q, head)

        mac = hmac.new(key, mem.read(a.src_addr, 64), hashlib.sha256).digest()
        a_out = await self._until("A's MAC", lambda: mem.read(a.dst_addr, 32) == mac)
        recs = self._records(cq_base)
        self.expect("zeroize", await self.zeroize(SLOT), 0)
        done = HceTbClock.cycle()
        a_rec = await self._until("A's record", lambda: a.tag in self._records(cq_base))
        recs = self._records(cq_base)
        for desc, what in ((p, "P"), (x, "X"), (a, "A")):
            rec = recs.get(desc.tag)
            if rec is None or rec.status != qm.ST_OK:
                errors.append(f"{name}: {what}: record {rec and rec.describe()}, expected ST_OK")
        if mem.read(p.dst_addr, 32) != hashlib.sha256(mem.read(p.src_addr, 64)).digest():
            errors.append(f"{name}: P's digest differs from hashlib's")
        if a_rec > done:
            errors.append(f"{name}: the zeroization's key_done_o came at aclk cycle "
                          f"{done - start}, before the record of A, which used the key (A's MAC "
                          f"in memory at {a_out - start}, its record at {a_rec - start}): an "
                          f"earlier record with A's identity freed A's retiring register")
        mem.revoke_write(("dst", "p"))
        mem.revoke_write(("dst", "a"))
        self.report(f"{name} ({env.cfg.name}): A's MAC in memory at aclk cycle {a_out - start}, "
                    f"the zeroization's key_done_o at {done - start}, A's record at "
                    f"{a_rec - start}")
