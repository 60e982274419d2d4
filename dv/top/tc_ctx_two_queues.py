"""Two queues submit parts of one session: the ordering rule holds and no part is lost.

Programming model, "Multi-part sessions", "Ordering within a queue and across queues": a part
whose slot is held by a job in flight from another queue ends at once with ST_CTX_BUSY and
changes nothing; two queues never hold one slot; every part completes, with ST_OK or with a
status that says it took no effect. The test opens SHA-256 and SHA3-512 sessions on queue 0,
then queues 0 and 1 both submit OP_UPDATE parts of each session (sizes from 0 bytes to 4 KiB,
distinct random contents) in bursts without waiting for each other. Each part must end ST_OK or
ST_CTX_BUSY, a ST_CTX_BUSY part must never reach an engine (the pairing monitor sees no job
header for it), at least one part must have been refused (or the rule was not exercised),
and two parts of different queues that took effect must not overlap in the engines (header to
status). Once every part has its record, one more OP_UPDATE on queue 1 must take effect (the
session moved as the specification tells software to move it), and the session is finished
on queue 0: its digest must equal the one-shot digest over the OP_INIT message, the parts
that ended ST_OK in the order of their records, and the moved part.
"""

import hashlib

import cocotb
from cocotb.triggers import ClockCycles

import hce_queue_model as qm
from hce_digest_scoreboard import independent_output
from tc_ctx_base import HceCtxTestBase

MODES = (qm.MODE_SHA256, qm.MODE_SHA3_512)
BURSTS = 4


class HceCtxTwoQueuesTest(HceCtxTestBase):
    """One session's parts from two queues."""

    max_cycles = 120_000

    async def _one_session(self, slot, mode):
        env = self.env
        gen = env.gen
        rng = env.rng
        drv = env.driver
        q_other = 1 % env.cfg.num_queues
        init_msg = rng.randbytes(rng.randint(0, 300))
        init = gen.session_part(qm.OP_INIT, mode, slot, init_msg)
        await self.submit_all({0: [init]})
        since = self.mon.mark()
        parts = {}
        exps = []

        async def submitter(q):
            for _ in range(BURSTS):
                # Each burst opens with a long part, so that the two queues' first bursts
                # overlap in time whatever the dispatch order.
                sizes = [rng.randint(1000, 4096)] + [
                    rng.choice([0, 1, rng.randint(1, 200), rng.randint(1000, 4096)])
                    for _ in range(rng.randint(0, 2))]
                descs = [gen.session_part(qm.OP_UPDATE, mode, slot, rng.randbytes(size))
                         for size in sizes]
                for desc in descs:
                    exp = drv.write_descriptor(q, desc)
                    # Either outcome is allowed; the test checks which one each part had.
                    exp.alt_status = (qm.ST_CTX_BUSY,)
                    parts[(q, exp.sq_index)] = desc
                    exps.append(exp)
                await drv.doorbell(q)
                await ClockCycles(env.clk, rng.randint(0, 600))

        tasks = [cocotb.start_soon(submitter(q)) for q in sorted({0, q_other})]
        for task in tasks:
            await task
        await drv.wait_all(max_idle=100_000)
        ok = []
        busy = 0
        for _, q, rec in drv.records:
            desc = parts.get((q, rec.sq_index))
            if desc is None or desc.tag != rec.tag:
                continue
            if rec.status == qm.ST_OK:
                ok.append((q, rec.sq_index, desc))
            elif rec.status == qm.ST_CTX_BUSY:
                busy += 1
                self.require(self.mon.header_of(q, rec.sq_index, since) is None,
                             f"q{q}[{rec.sq_index}] ended ST_CTX_BUSY after reaching an engine")
            else:
                self.fail(f"q{q}[{rec.sq_index}]: part ended "
                          f"{qm.STATUS_NAMES.get(rec.status, hex(rec.status))}, expected ST_OK "
                          f"or ST_CTX_BUSY")
        self.require(busy > 0, f"slot {slot}: no part was refused with ST_CTX_BUSY; the rule "
                     f"was not exercised")
        self._check_no_overlap(ok, since)
        message = init_msg + b"".join(self.env.mem.read(d.src_addr, d.src_len)
                                      for _, _, d in ok)
        # Software that moves the session waits for the last record of the old queue: a part
        # on the other queue then takes effect.
        moved = gen.session_part(qm.OP_UPDATE, mode, slot, rng.randbytes(rng.randint(1, 500)))
        exp = drv.write_descriptor(q_other, moved)
        exp.status = qm.ST_OK
        await drv.doorbell(q_other)
        await drv.wait_all(max_idle=100_000)
        message += env.mem.read(moved.src_addr, moved.src_len)
        final = gen.session_part(qm.OP_FINAL, mode, slot, b"")
        exp = drv.write_descriptor(0, final)
        want = independent_output(qm.OP_HASH, mode, message, 0)
        exp.status = qm.ST_OK
        exp.output = want
        exp.out_bytes = len(want)
        env.mem.allow_write(("dst", 0, exp.sq_index), final.dst_addr, len(want), "final")
        await drv.doorbell(0)
        await drv.wait_all(max_idle=100_000)
        self.report(f"{self.get_type_name()} ({env.cfg.name}): slot {slot} "
                    f"{qm.MODE_NAMES[mode]}: {len(exps)} parts from two queues, {len(ok)} took "
                    f"effect, {busy} ST_CTX_BUSY; digest of {len(message)} bytes "
                    f"{hashlib.sha256(want).hexdigest()[:8]} checked")

    def _check_no_overlap(self, ok, since):
        spans = []
        for q, index, _ in ok:
            hdr = self.mon.header_of(q, index, since)
            sts = [s for s in self.mon.statuses[since[1]:] if (s.queue, s.sq_index) == (q, index)]
            if hdr is None or not sts:
                self.fail(f"q{q}[{index}]: no engine header or status seen for a part that "
                          f"took effect")
                continue
            spans.append((hdr.cycle, sts[-1].cycle, q, index))
        spans.sort()
        for a, b in zip(spans, spans[1:]):
            if a[2] != b[2] and b[0] < a[1]:
                self.fail(f"q{a[2]}[{a[3]}] (eclk {a[0]} to {a[1]}) and q{b[2]}[{b[3]}] (from "
                          f"{b[0]}) of two queues held one slot at once")

    async def seq_body(self):
        await self.prepare(latency=(0, 20), backpressure=0.05, ring_log2=4)
        for i, mode in enumerate(MODES):
            await self._one_session(i % self.env.cfg.num_ctx, mode)
