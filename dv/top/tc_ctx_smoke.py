"""Multi-part sessions end to end: one session per unkeyed mode family, and the update latency.

From the programming model ("Multi-part sessions"): a session of SHA-256, SHA-512, SHA3-256
and SHAKE128 in slot ctx, cut into parts (OP_INIT, OP_UPDATE of 0 bytes, of 1 byte, of a
block edge, of several KiB, OP_FINAL), writes at its OP_FINAL the digest that hashlib gives
for the whole message, and INIT, UPDATE and CLEAR write nothing (out_bytes 0); an UPDATE after
the session's FINAL, or on a cleared slot, ends with ST_CTX_INVALID. The queue model does not
model sessions, so this test gives the completion scoreboard its expectations for the parts
itself, from hashlib; every other check of the environment runs as usual.

PERF top_ctx_update_cycles (context store microarchitecture, "Cycle budget"): a 1 KiB
OP_UPDATE of a SHA-256 session whose slot holds no partial block, on an idle engine with the
specification's 20-cycle memory, from the AXI4-Lite W handshake of its doorbell to the BRESP of
its completion record, in aclk cycles: once right after the session's previous part on the
same core (the state words are skipped: with affinity) and once after a part of another
session (the state words are restored: without affinity). The specification sets no limit;
the design's budget is 1,435 cycles, which is reported beside the figure. The read model
serves the bursts of a read one after the other, so the update's later bursts come later than
the specification's 20-cycle memory would bring them: the figure is an upper bound.
"""

import hashlib

import cocotb
from cocotb.triggers import ClockCycles

import hce_queue_model as qm
from tc_latency import HceLatencyTest, MEMORY_CYCLES

OP_INIT, OP_UPDATE, OP_FINAL, OP_CLEAR = 0x05, 0x06, 0x07, 0x09
ST_CTX_INVALID = 0x38
BUDGET = 1435
SHAKE_OUT = 100
SESSIONS = [(qm.MODE_SHA256, "sha256"), (qm.MODE_SHA512, "sha512"),
            (qm.MODE_SHA3_256, "sha3_256"), (qm.MODE_SHAKE128, "shake_128")]


class HceCtxSmokeTest(HceLatencyTest):
    """Sessions of four modes, bad parts, and the PERF line of a 1 KiB update."""

    max_cycles = 81_000

    def _install_session_model(self):
        """Expectations of the session parts, from hashlib; other jobs go to the queue model."""
        model = self.env.model
        predict = model.predict
        self.sess_msgs = {}
        self.sess_expect = {}

        def predict_parts(q, index, desc):
            if desc.opcode not in (OP_INIT, OP_UPDATE, OP_FINAL, OP_CLEAR):
                return predict(q, index, desc)
            status, output = self.sess_expect.pop((q, index))
            irq = bool(desc.flags & (1 << qm.FLAG_IRQ)) or status != qm.ST_OK
            write_range = (desc.dst_addr, len(output)) if output else None
            return qm.HceExpected(q, index, desc, status, desc.tag, desc.opcode, len(output),
                                  output, write_range, irq)

        model.predict = predict_parts

    def _part(self, opcode, mode, slot, length, out_len=0, status=qm.ST_OK, output=b""):
        """A descriptor of one part; its expectation is registered for the next submission."""
        env = self.env
        desc = env.gen.hash_job(mode, length, out_len=out_len, opcode=opcode, src_offset=0,
                                dst_offset=0)
        desc.ctx_slot = slot
        if opcode == OP_FINAL:
            # The generator sizes the output buffer of one-shot jobs only.
            size = out_len or qm.DIGEST_BYTES[mode]
            desc.dst_addr = env.mem.alloc(size, offset=0, fill=0x5A)
        msg = env.mem.read(desc.src_addr, length) if length else b""
        st = env.model.queues[0]
        self.sess_expect[(0, st.sq_tail)] = (status, output)
        return desc, msg

    async def _run_part(self, opcode, mode, slot, length, out_len=0, status=qm.ST_OK,
                        expect_output=None):
        """Submit one part, wait for its record; returns its message bytes."""
        desc, msg = self._part(opcode, mode, slot, length, out_len, status)
        if expect_output is not None:
            key = (0, self.env.model.queues[0].sq_tail)
            self.sess_expect[key] = (status, expect_output(msg))
        await self.env.driver.submit(0, [desc])
        await self.env.driver.wait_all(max_idle=20_000)
        return msg

    async def _sessions(self):
        """One session per mode family in slot 1, with chunks at the edges, then bad parts."""
        slot = 1
        for mode, name in SESSIONS:
            blk = qm.BLOCK_BYTES[mode]
            out_len = SHAKE_OUT if mode == qm.MODE_SHAKE128 else 0
            whole = await self._run_part(OP_INIT, mode, slot, blk + 3)
            for length in (0, 1, blk - 4, 2 * blk, 3000):
                whole += await self._run_part(OP_UPDATE, mode, slot, length)

            def digest(msg, mode=mode, name=name, out_len=out_len, before=whole):
                h = hashlib.new(name, before + msg)
                return h.digest(out_len) if mode == qm.MODE_SHAKE128 else h.digest()
            await self._run_part(OP_FINAL, mode, slot, 77, out_len=out_len, expect_output=digest)
            # The session has ended: the slot is empty.
            await self._run_part(OP_UPDATE, mode, slot, 10, status=ST_CTX_INVALID)
        # A clear ends a session at once; a clear of an empty slot succeeds too.
        await self._run_part(OP_INIT, qm.MODE_SHA256, slot, 5)
        await self._run_part(OP_CLEAR, qm.MODE_SHA256, slot, 0)
        await self._run_part(OP_UPDATE, qm.MODE_SHA256, slot, 5, status=ST_CTX_INVALID)
        await self._run_part(OP_CLEAR, qm.MODE_SHA256, slot, 0)

    async def _timed_update(self, slot):
        """Doorbell W handshake to the record's BRESP of a 1 KiB SHA-256 update of slot."""
        await ClockCycles(self.env.clk, 200)
        desc, _msg = self._part(OP_UPDATE, qm.MODE_SHA256, slot, 1024)
        start, _record, end = await self._doorbell_to_record(desc, max_idle=20_000)
        return end - start

    async def body(self):
        env = self.env
        self._last_w = []
        self._b_seen = 0
        env.set_latency(read=(MEMORY_CYCLES, MEMORY_CYCLES), write=(0, 0))
        env.set_backpressure(0)
        self._hold_b_after_last_w()
        # The 20-cycle memory's write side needs every last W beat seen (HceLatencyTest).
        events = []
        timing = []
        timeline = cocotb.start_soon(self._timeline(events, timing))
        self._install_session_model()
        await self.setup_queues([0])
        await self._sessions()
        # PERF: slot 2 holds a SHA-256 session of whole blocks, slot 3 another one.
        await self._run_part(OP_INIT, qm.MODE_SHA256, 2, 64)
        await self._run_part(OP_INIT, qm.MODE_SHA256, 3, 64)
        await self._run_part(OP_UPDATE, qm.MODE_SHA256, 2, 64)
        with_aff = await self._timed_update(2)
        await self._run_part(OP_UPDATE, qm.MODE_SHA256, 3, 64)
        without_aff = await self._timed_update(2)
        self.report(f"PERF top_ctx_update_cycles {with_aff} aclk_cycles with affinity, "
                    f"{without_aff} without (budget {BUDGET}, no specification limit)")
        timeline.cancel()
        # The read model serves the bursts of one read in order, one at a time: a burst behind
        # another has its first beat later than 20 cycles after its AR, so with several bursts
        # in flight the memory is slower than the specification's and the figure an upper
        # bound. The bursts that came late are counted in the report.
        self.report(f"{self.get_type_name()}: {env.cpl_sb.summary()}; read bursts later than "
                    f"the 20-cycle memory: {len(timing)}")
