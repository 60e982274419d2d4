"""A job identity reused while its first job's record is still unwritten, and a zeroization that
must wait for both jobs.

Key store microarchitecture ("Users": a job's retiring register holds its slot and job
identity until its completion record is written; ZEROIZE waits in its drain for the user and
retiring registers, so its done report comes after the records of every job that held the
key) and the programming model ("Rings and doorbells": the engine advances SQ_HEAD as it hands
a descriptor on, so software may write that ring position again before the first job's record;
records are told apart by tag and sq_index). Queue q has a 4-entry submission ring, so its jobs
in flight outnumber its ring entries; queue q2 carries long hash jobs. Each round:

1. load key slot s (HMAC-SHA-2 and KMAC policy) over the load port;
2. A: an OP_MAC job on s at ring position i of q, its completion record's write response held
   HOLD_A aclk cycles: A's status leaves its engine E and its record waits;
3. three short jobs (hash or MAC on s) at positions i + 1 .. i + 3 of q, each written once
   SQ_HEAD shows the ring has room; long hash jobs on q2, one at a time, until one runs on E
   (at most NumCores - 1 of them), so that E is busy and another engine is free;
4. B: an OP_MAC job on s at position i again (the same job identity as A), written once
   SQ_HEAD shows room, its output write response held HOLD_B (> HOLD_A) cycles; B runs on an
   engine F, and the test waits for B's status to leave F;
5. ZEROIZE s over the load port. A and B both used the key and both are past their release
   point: both end ST_OK, and the done report must come after both records are written, B's
   included, whose write can only start HOLD_B cycles after its output.

Checked: every job that used the key (ST_OK or ST_KEY_ZEROIZED) has its record written before
the zeroization's key_done_o; every job ends as the queue model predicts (A and B ST_OK), its
output checked against cryptography, hashlib and pycryptodome (the digest scoreboard) and the
queue model; every record's tag, sq_index and phase. The engines that ran A and B are read from
the engines' job and status ports (the pairing monitor), only to tell whether a round reached
the state above (B's job header at an engine other than A's while A's record waits: two jobs
of one identity in two engines): the test fails if no round did, since the done report's
check is then not made. Seeded by HCE_SEED.
"""

from cocotb.triggers import ClockCycles

import hce_key_model as km
import hce_queue_model as qm
from hce_key_test_base import HceKeyTestBase
from hce_pair_monitor import HcePairMonitor
from hce_sw_driver import HceHang
from hce_tb_clock import HceTbClock
from hce_tb_regs import HceRegs
from hce_test_base import SEED

ALL_MODES = km.policy_word(qm.SHA2_MODES, qm.KMAC_MODES)
MAC_MODES = (qm.MODE_SHA256, qm.MODE_SHA512, qm.MODE_KMAC256)
USED = (qm.ST_OK, qm.ST_KEY_ZEROIZED)
SQ_LOG2 = 2                  # a 4-entry submission ring on queue q
CQ_LOG2 = 5
HOLD_A = 4_000               # aclk cycles A's record write response is held
HOLD_B = 9_000               # aclk cycles B's output write response is held
LONG_LEN = (6_000, 8_000)    # the hash jobs that keep an engine busy
ROUNDS = 4
POLL = 10
WAIT_CYCLES = 3_000          # bound of each wait for a header, a status or ring room


class HceKeyRetireReuseTest(HceKeyTestBase):
    """Zeroization done report against two jobs of one reused job identity."""

    max_cycles = 170_000

    async def body(self):
        env = self.env
        cfg = env.cfg
        rng = env.rng
        drv = env.driver
        name = self.get_type_name()
        self.start_keys()
        env.set_latency(read=(0, 20), write=(0, 20), write_resp=(0, 20))
        q, q2 = rng.sample(range(cfg.num_queues), 2)
        await drv.init_global()
        await drv.setup_queue(q, sq_log2=SQ_LOG2, cq_log2=CQ_LOG2)
        await drv.setup_queue(q2, sq_log2=5, cq_log2=CQ_LOG2)
        self.mon = HcePairMonitor(env.dut, cfg.num_cores)
        self.mon.start()
        self.q = q
        self.written = {}          # (queue, sq_index, tag) -> (status, aclk cycle of the record)
        slot_written = {}          # (queue, completion slot) -> aclk cycle of its last write

        def on_write(addr, length, cycle):
            for qq, ring in drv.rings.items():
                if ring.cq_base <= addr < ring.cq_end:
                    slot_written[(qq, (addr - ring.cq_base) // qm.CPL_BYTES)] = cycle

        def on_record(qq, rec, cycle):
            # The driver takes records in slot order; the record's own write may come earlier.
            ring = drv.rings[qq]
            cq_slot = (ring.consumed - 1) % ring.cq_size
            self.written[(qq, rec.sq_index, rec.tag)] = (rec.status,
                                                          slot_written.get((qq, cq_slot), cycle))

        env.wr.listeners.insert(0, on_write)
        drv.record_listeners.append(on_record)
        self.report(f"{name} ({cfg.name}): HCE_SEED={SEED}, q={q} (ring of {1 << SQ_LOG2}), "
                    f"q2={q2}")
        reached = 0
        for rnd in range(ROUNDS):
            reached += await self._round(rnd, q2)
        self.mon.stop()
        if not reached:
            drv.errors.append(f"{name}: no round had B at another engine than A's while A's "
                              f"record waited: the done report's check was not made")
        await drv.check_and_clear_irqs()
        self.report(f"{name} ({cfg.name}): {reached} of {ROUNDS} rounds reached the reused "
                    f"identity in two engines; {env.cpl_sb.summary()}, "
                    f"{env.digest_sb.checked} outputs checked by the libraries")

    # ---- one round ------------------------------------------------------------------------
    async def _round(self, rnd, q2):
        env = self.env
        rng = env.rng
        drv = env.driver
        q = self.q
        st = env.model.queues[q]
        slot = rng.randrange(env.cfg.num_keys)
        key = self.random_key(rng.randint(16, 64))
        self.expect(f"round {rnd} load", await self.load(slot, key, ALL_MODES), km.KEY_REF_NONE)
        mark = self.mon.mark()
        index = st.sq_tail
        users = []                 # expectations of the jobs on slot s
        # A: nothing else of q is in flight, so its record takes the next completion slot.
        a_desc = self._mac(slot)
        env.wr.hold_responses(env.model.cq_slot_addr(q, st.cq_written), qm.CPL_BYTES, HOLD_A)
        a_exp = (await self._submit_by_head(q, [a_desc]))[0]
        users.append(a_exp)
        a_core = (await self._header(mark, q, index, 0, "A")).core
        await self._status(mark, q, index, 0, "A")
        fillers = [self._mac(slot) if rng.random() < 0.5 else
                   env.gen.hash_job(rng.choice([qm.MODE_SHA256, qm.MODE_SHA3_256]),
                                    rng.randint(0, 200)) for _ in range(3)]
        for exp in await self._submit_by_head(q, fillers):
            if exp.desc.opcode == qm.OP_MAC:
                # A MAC filler may wait for an engine's key registers past the zeroization.
                exp.alt_status = (qm.ST_KEY_ZEROIZED, qm.ST_KEY_EMPTY)
                users.append(exp)
        busy = await self._occupy(mark, q2, a_core)
        b_desc = self._mac(slot)
        env.wr.hold_responses(b_desc.dst_addr, 1, HOLD_B)
        b_exp = (await self._submit_by_head(q, [b_desc]))[0]
        users.append(b_exp)
        b_core = (await self._header(mark, q, index, 1, "B")).core
        a_waits = (q, index, a_desc.tag) not in self.written
        # B waits for its engine's key registers if it runs on A's: up to A's record.
        await self._status(mark, q, index, 1, "B", WAIT_CYCLES + HOLD_A)
        a_waits_status = (q, index, a_desc.tag) not in self.written
        state = b_core != a_core and a_waits
        self.report(f"round {rnd}: slot {slot}, position {index}: A {qm.MODE_NAMES[a_desc.mode]} "
                    f"on core {a_core}, B {qm.MODE_NAMES[b_desc.mode]} on core {b_core}, engine "
                    f"of A {'busy' if busy else 'not busy'} with a hash job, A's record "
                    f"{'waiting' if a_waits else 'written'} at B's header and "
                    f"{'waiting' if a_waits_status else 'written'} at B's status: "
                    f"{'reached' if state else 'not reached'}")
        reason = await self.zeroize(slot)
        done = HceTbClock.cycle()
        self.expect(f"round {rnd} zeroize", reason, km.KEY_REF_NONE)
        await drv.wait_all(max_idle=40_000)
        for exp in users:
            status, cycle = self.written.get((q, exp.sq_index, exp.desc.tag), (None, None))
            if status in USED and cycle >= done:
                drv.errors.append(
                    f"{self.get_type_name()}: round {rnd}: q={q} sq_index={exp.sq_index} "
                    f"tag=0x{exp.desc.tag:04x} used the key ({qm.STATUS_NAMES.get(status)}) and "
                    f"its record was written at aclk cycle {cycle}, after the zeroization's "
                    f"key_done_o at {done}")
        self.report(f"round {rnd}: key_done_o at aclk cycle {done}; records of the key's users "
                    + ", ".join(f"0x{e.desc.tag:04x}@"
                                f"{self.written.get((q, e.sq_index, e.desc.tag), (0, None))[1]}"
                                for e in users))
        env.wr.clear_holds()
        return int(state)

    # ---- helpers --------------------------------------------------------------------------
    def _mac(self, slot):
        rng = self.env.rng
        mode = rng.choice(MAC_MODES)
        return self.mac_desc(mode, slot, rng.randint(0, 300),
                             rng.choice([0, 32, 64]) if mode == qm.MODE_KMAC256 else 0)

    async def _submit_by_head(self, q, descs):
        """Write each descriptor once SQ_HEAD shows a free ring entry (the ring holds at most
        size - 1 descriptors not handed on), then ring the doorbell."""
        env = self.env
        drv = env.driver
        st = env.model.queues[q]
        exps = []
        for desc in descs:
            start = HceTbClock.cycle()
            while True:
                head = await env.csr.qread(q, HceRegs.SQ_HEAD)
                if (st.sq_tail - head) % st.sq_size < st.sq_size - 1:
                    break
                if HceTbClock.cycle() - start > WAIT_CYCLES:
                    raise HceHang(f"{self.get_type_name()}: q={q}: no ring room within "
                                  f"{WAIT_CYCLES} aclk cycles (SQ_HEAD {head}, tail "
                                  f"{st.sq_tail}); outstanding: {drv.outstanding_text()}")
                await ClockCycles(env.clk, POLL)
            exps.append(drv.write_descriptor(q, desc, reuse=True))
            await drv.doorbell(q)
        return exps

    async def _wait(self, find, what, bound=WAIT_CYCLES):
        start = HceTbClock.cycle()
        while True:
            found = find()
            if found is not None:
                return found
            if HceTbClock.cycle() - start > bound:
                raise HceHang(f"{self.get_type_name()}: {what} not seen within {bound} aclk "
                              f"cycles; outstanding: {self.env.driver.outstanding_text()}")
            await ClockCycles(self.env.clk, POLL)

    async def _header(self, mark, q, index, nth, what):
        """The nth job header of (q, index) at an engine since mark."""
        def find():
            hits = [h for h in self.mon.headers[mark[0]:] if (h.queue, h.sq_index) == (q, index)]
            return hits[nth] if len(hits) > nth else None
        return await self._wait(find, f"{what}'s job header")

    async def _status(self, mark, q, index, nth, what, bound=WAIT_CYCLES):
        """The nth job status of (q, index) out of an engine since mark."""
        def find():
            hits = [s for s in self.mon.statuses[mark[1]:] if (s.queue, s.sq_index) == (q, index)]
            return hits[nth] if len(hits) > nth else None
        return await self._wait(find, f"{what}'s job status", bound)

    async def _occupy(self, mark, q2, core):
        """Long hash jobs on q2, one at a time, until one runs on `core`; True if one does."""
        env = self.env
        for _ in range(env.cfg.num_cores - 1):
            desc = env.gen.hash_job(env.rng.choice([qm.MODE_SHA512, qm.MODE_SHA3_512]),
                                    env.rng.randint(*LONG_LEN))
            exp = (await env.driver.submit(q2, [desc]))[0]
            hdr = await self._header(mark, q2, exp.sq_index, 0, "a long job")
            if hdr.core == core:
                return True
        return False
