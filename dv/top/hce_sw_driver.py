"""Software driver model: ring set-up, descriptor writes, doorbells and completion consumption.

It does what the block's driver software does. It places each queue's submission and completion
rings in memory and programs their registers, writes descriptors into the submission ring and
rings the doorbell (SQ_TAIL), and consumes completion records, then gives the slots back
(CQ_HEAD). Consumption is driven by the write monitor. A record is taken once all 16 bytes of
its slot have been written and every slot before it has been taken, as software reads the ring
in slot order (the memory may complete record writes out of order). Every record goes
to the completion scoreboard and the digest scoreboard. At most size - 1 descriptors are
outstanding per submission ring, as the ring's empty rule (head == tail) requires, and a slot
is written again only after the record of the descriptor it held. A hang is described by the
descriptors still outstanding (queue, submission index, opcode and fields), each with the last
bus burst the testbench saw of it (its descriptor fetch, a source read or an output write,
from a short history of AR and AW addresses), and so the last unit known to have worked on it.
"""

from collections import deque

import cocotb
from cocotb.triggers import Event, First

import hce_queue_model as qm
from hce_tb_clock import HceClockCycles, HceTbClock
from hce_tb_regs import HceRegs


# AR and AW bursts kept for the hang description.
BUS_HISTORY = 512


class HceHang(Exception):
    """No completion record arrived within the allowed number of aclk cycles."""


class _Ring:
    def __init__(self, sq_base, sq_log2, cq_base, cq_log2):
        self.sq_base = sq_base
        self.sq_log2 = sq_log2
        self.cq_base = cq_base
        self.cq_log2 = cq_log2
        self.consumed = 0
        self.slot_mask = {}
        self.full_slots = set()       # slots holding a whole record not yet consumed
        self.head_event = Event()
        self.head_task = None
        self.rung = 0

    @property
    def cq_size(self):
        return 1 << self.cq_log2

    @property
    def cq_end(self):
        return self.cq_base + qm.CPL_BYTES * self.cq_size


class HceSwDriver:
    """The software side of the programming model."""

    def __init__(self, env):
        self.env = env
        self.mem = env.mem
        self.csr = env.csr
        self.model = env.model
        self.cfg = env.cfg
        self.rng = env.rng
        self.rings = {}
        self.progress = Event()
        self.records = []             # (cycle, queue, HceCompletion)
        self.dst_keys = {}            # (queue, sq_index, tag) -> output write permission key
        self.errors = []
        self.err_seen = False
        self.test_name = "?"
        self.record_listeners = []    # callables (queue, record, cycle)
        env.wr.listeners.append(self._on_write)
        self.bus_history = deque(maxlen=BUS_HISTORY)   # (cycle, "read" or "write", addr, bytes)
        lanes = self.cfg.axi_data_w // 8
        env.rd.ar_listeners.append(
            lambda addr, length, cycle: self.bus_history.append((cycle, "read", addr, length)))
        env.wr.aw_listeners.append(
            lambda addr, beats, cycle: self.bus_history.append((cycle, "write", addr,
                                                                beats * lanes)))

    # ---- set-up -----------------------------------------------------------------------------
    async def init_global(self, irq_enable=None):
        if irq_enable is None:
            irq_enable = ((1 << self.cfg.num_queues) - 1) | HceRegs.IRQ_ERR
        await self.csr.write(HceRegs.IRQ_ENABLE, irq_enable)
        await self.csr.write(HceRegs.CTRL, HceRegs.CTRL_ENABLE)

    async def setup_queue(self, q, sq_log2=6, cq_log2=6, halt_on_err=False, weight=1):
        sq_base = self.mem.alloc(qm.DESC_BYTES << sq_log2, align=4096,
                                 offset=self.rng.randrange(0, 4096, 64), fill=0)
        cq_base = self.mem.alloc(qm.CPL_BYTES << cq_log2, align=4096,
                                 offset=self.rng.randrange(0, 4096, 16), fill=0)
        ring = _Ring(sq_base, sq_log2, cq_base, cq_log2)
        self.rings[q] = ring
        self.model.configure_queue(q, sq_base, sq_log2, cq_base, cq_log2, halt_on_err)
        self.mem.allow_write(("cq", q), cq_base, qm.CPL_BYTES << cq_log2, f"q{q} ring")
        await self.csr.qwrite(q, HceRegs.QCTRL, 0)
        await self.csr.qwrite(q, HceRegs.SQ_BASE_LO, sq_base & 0xFFFFFFFF)
        await self.csr.qwrite(q, HceRegs.SQ_BASE_HI, sq_base >> 32)
        await self.csr.qwrite(q, HceRegs.CQ_BASE_LO, cq_base & 0xFFFFFFFF)
        await self.csr.qwrite(q, HceRegs.CQ_BASE_HI, cq_base >> 32)
        await self.csr.qwrite(q, HceRegs.SIZE, HceRegs.size_value(sq_log2, cq_log2))
        await self.csr.qwrite(q, HceRegs.SQ_HEAD, 0)
        # A queue set up again without a block reset still holds its old tail.
        await self.csr.qwrite(q, HceRegs.SQ_TAIL, 0)
        await self.csr.qwrite(q, HceRegs.CQ_HEAD, 0)
        await self.csr.qwrite(q, HceRegs.QCTRL, HceRegs.qctrl_value(True, halt_on_err, weight))
        ring.head_task = cocotb.start_soon(self._head_updater(q, ring))

    def stop_head_updates(self):
        for ring in self.rings.values():
            if ring.head_task is not None:
                ring.head_task.cancel()
                ring.head_task = None

    def forget(self):
        """After a reset: the design has forgotten every ring and job."""
        self.stop_head_updates()
        self.rings = {}
        self.mem.revoke_all()
        self.dst_keys.clear()
        self.env.digest_sb.forget_all()
        self.err_seen = False

    # ---- submission -------------------------------------------------------------------------
    def write_descriptor(self, q, desc, reuse=False):
        """Write desc into queue q's next submission slot (no doorbell yet). reuse: the slot
        was found free by SQ_HEAD while its earlier descriptor may have no record yet (the
        queue model's `reuse`)."""
        st = self.model.queues[q]
        index = st.sq_tail
        self.mem.write(self.model.sq_slot_addr(q, index), desc.pack())
        self.env.digest_sb.register(q, index, desc)
        exp = self.model.submit(q, desc, reuse=reuse)
        if exp.write_range is not None:
            key = ("dst", q, index)
            if reuse and key in self.mem.writable:
                # The earlier job of this ring position still may write: a key of its own.
                key = ("dst", q, index, desc.tag)
            self.dst_keys[(q, index, desc.tag)] = key
            self.mem.allow_write(key, exp.write_range[0], exp.write_range[1],
                                 f"q{q}[{index}] output")
        return exp

    async def doorbell(self, q):
        await self.csr.qwrite(q, HceRegs.SQ_TAIL, self.model.queues[q].sq_tail)
        self.rings[q].rung = self.model.queues[q].sq_tail

    async def submit(self, q, descs, max_idle=40000):
        """Write descs into the ring of queue q, ringing the doorbell whenever the ring is full
        and after the last one."""
        exps = []
        st = self.model.queues[q]
        for desc in descs:
            # The ring is full with size - 1 descriptors outstanding; and a slot is reused only
            # after its previous descriptor's record (records come in any order, so a free
            # count alone does not free the slot at the tail).
            while len(st.outstanding) >= st.sq_size - 1 or st.sq_tail in st.outstanding:
                if self.rings[q].rung != st.sq_tail:
                    await self.doorbell(q)
                await self._wait_progress(max_idle, f"ring of queue {q} full")
            exps.append(self.write_descriptor(q, desc))
        await self.doorbell(q)
        return exps

    # ---- completion consumption -------------------------------------------------------------
    def _on_write(self, addr, length, cycle):
        for q, ring in self.rings.items():
            if addr >= ring.cq_end or addr + length <= ring.cq_base:
                continue
            lo = max(addr, ring.cq_base) - ring.cq_base
            hi = min(addr + length, ring.cq_end) - ring.cq_base
            for slot in range(lo // qm.CPL_BYTES, (hi - 1) // qm.CPL_BYTES + 1):
                s_lo = max(lo, slot * qm.CPL_BYTES) - slot * qm.CPL_BYTES
                s_hi = min(hi, (slot + 1) * qm.CPL_BYTES) - slot * qm.CPL_BYTES
                mask = ring.slot_mask.get(slot, 0) | (((1 << (s_hi - s_lo)) - 1) << s_lo)
                if mask == 0xFFFF:
                    ring.slot_mask.pop(slot, None)
                    ring.full_slots.add(slot)
                else:
                    ring.slot_mask[slot] = mask
            # Software reads the ring in slot order: a record whose write completed before
            # the one in the slot ahead of it (write responses may come out of order) waits.
            while ring.consumed % ring.cq_size in ring.full_slots:
                slot = ring.consumed % ring.cq_size
                ring.full_slots.discard(slot)
                self._consume(q, ring, slot, cycle)

    def _consume(self, q, ring, slot, cycle):
        expected_slot = ring.consumed % ring.cq_size
        raw = self.mem.read(ring.cq_base + qm.CPL_BYTES * slot, qm.CPL_BYTES)
        rec = qm.HceCompletion.unpack(raw)
        if slot != expected_slot:
            self.errors.append(f"{self.test_name}: q={q} record {rec.describe()} written to "
                               f"completion slot {slot}, expected slot {expected_slot}")
        ring.consumed += 1
        exp = self.env.cpl_sb.observe(q, rec, self.test_name)
        if exp is not None and exp.status == qm.ST_OK and rec.status == qm.ST_OK and exp.output:
            got = self.mem.read(exp.desc.dst_addr, len(exp.output))
            if got != exp.output:
                self.errors.append(f"{self.test_name}: q={q} sq_index={rec.sq_index} "
                                   f"{exp.desc.describe()}: output {got.hex()}, the queue "
                                   f"model expects {exp.output.hex()}")
        self.env.digest_sb.check(q, rec, self.test_name)
        key = ("dst", q, rec.sq_index)
        if exp is not None:
            key = self.dst_keys.pop((q, rec.sq_index, exp.desc.tag), key)
        self.mem.revoke_write(key)
        if rec.status != qm.ST_OK:
            self.err_seen = True
        self.records.append((cycle, q, rec))
        for listener in list(self.record_listeners):
            listener(q, rec, cycle)
        ring.head_event.set()
        self.progress.set()

    def skip_record(self, q):
        """The next record of queue q was lost to a write error (the test says so once the
        design's CQ_TAIL has moved past it): software steps over its slot."""
        ring = self.rings[q]
        ring.slot_mask.pop(ring.consumed % ring.cq_size, None)
        ring.consumed += 1
        self.err_seen = True
        ring.head_event.set()
        while ring.consumed % ring.cq_size in ring.full_slots:
            slot = ring.consumed % ring.cq_size
            ring.full_slots.discard(slot)
            self._consume(q, ring, slot, HceTbClock.cycle())

    async def _head_updater(self, q, ring):
        """Give consumed completion slots back; several records share one CQ_HEAD write."""
        written = 0
        while True:
            await ring.head_event.wait()
            ring.head_event.clear()
            head = ring.consumed % ring.cq_size
            if head != written:
                await self.csr.qwrite(q, HceRegs.CQ_HEAD, head)
                written = head

    # ---- waiting ----------------------------------------------------------------------------
    async def _wait_progress(self, max_idle, what):
        # Several coroutines wait on the same event: progress is judged by the record count.
        seen = len(self.records)
        if self.progress.is_set():
            self.progress.clear()
        await First(self.progress.wait(), HceClockCycles(self.env.clk, max_idle))
        if len(self.records) == seen:
            raise HceHang(f"{self.test_name}: {what}: no completion record for {max_idle} aclk "
                          f"cycles; outstanding: {self.outstanding_text()}")

    async def wait_all(self, max_idle=40000):
        """Wait until every submitted descriptor has its record; a stall of max_idle aclk
        cycles without any record is a hang."""
        while not self.model.all_done():
            await self._wait_progress(max_idle, "waiting for completions")
        # Let the last CQ_HEAD write and interrupt updates settle.
        await HceClockCycles(self.env.clk, 40)

    def last_seen(self, exp):
        """The last burst of the history that touched exp's descriptor slot, source or
        output, as text naming the unit that issued it."""
        desc = exp.desc
        st = self.model.queues[exp.queue]
        slot = st.sq_base + qm.DESC_BYTES * (exp.sq_index % st.sq_size)
        ranges = [("read", slot, qm.DESC_BYTES, "descriptor fetch (queue manager)"),
                  ("read", desc.src_addr, desc.src_len, "source read (read DMA)"),
                  ("write", desc.dst_addr, desc.out_len, "output write (write DMA)")]
        for cycle, kind, addr, length in reversed(self.bus_history):
            for want, lo, size, what in ranges:
                if kind == want and size and addr < lo + size and lo < addr + length:
                    return f"last seen: {what} at aclk cycle {cycle}"
        return f"last seen: none of its bursts among the last {len(self.bus_history)}"

    def outstanding_text(self, limit=12):
        items = []
        for q in range(self.cfg.num_queues):
            for exp in self.model.queues[q].outstanding.values():
                items.append(f"{exp.describe()} [{self.last_seen(exp)}]")
        more = f" ... and {len(items) - limit} more" if len(items) > limit else ""
        return "; ".join(items[:limit]) + more if items else "none"

    # ---- interrupts -------------------------------------------------------------------------
    async def check_and_clear_irqs(self):
        """IRQ_STATUS holds exactly the bits the records since the last clear set, the
        interrupt outputs follow STATUS & ENABLE, and W1C clears them."""
        status = await self.csr.read(HceRegs.IRQ_STATUS)
        enable = await self.csr.read(HceRegs.IRQ_ENABLE)
        expected = 0
        for q in range(self.cfg.num_queues):
            if self.model.queues[q].irq_pending:
                expected |= 1 << q
        if self.err_seen:
            expected |= HceRegs.IRQ_ERR
        if status != expected:
            self.errors.append(f"{self.test_name}: IRQ_STATUS 0x{status:03x}, expected "
                               f"0x{expected:03x}")
        cq_pins = int(self.env.dut.irq_cq_o.value)
        err_pin = int(self.env.dut.irq_err_o.value)
        qmask = (1 << self.cfg.num_queues) - 1
        if cq_pins != status & enable & qmask or err_pin != int(bool(status & enable
                                                                        & HceRegs.IRQ_ERR)):
            self.errors.append(f"{self.test_name}: irq_cq_o=0x{cq_pins:x} irq_err_o={err_pin} "
                               f"do not match IRQ_STATUS 0x{status:03x} & IRQ_ENABLE "
                               f"0x{enable:03x}")
        await self.csr.write(HceRegs.IRQ_STATUS, status)
        await HceClockCycles(self.env.clk, 4)
        after = await self.csr.read(HceRegs.IRQ_STATUS)
        if after & status:
            self.errors.append(f"{self.test_name}: IRQ_STATUS 0x{after:03x} after writing 1 to "
                               f"clear 0x{status:03x}")
        for q in range(self.cfg.num_queues):
            self.model.queues[q].irq_pending = False
        self.err_seen = False

    def now(self):
        return HceTbClock.cycle()
