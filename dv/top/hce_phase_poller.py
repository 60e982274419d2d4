"""Software that polls completion records by their phase bit, as the programming guide allows.

HcePhasePoller reads each queue's completion ring the way polling software does: it watches
the slot at its consumer index and takes the record the moment the slot's phase bit (byte 4,
bit 0) equals the phase of the present pass over the ring (1 on the first pass, flipping at
each wrap), reading all 16 bytes at that moment. It looks after every write the memory model
makes visible (with HceTbAxiWrite.beat_visible, after every beat), so it sees a record in
every state another reader could see it in.

The driver (HceSwDriver) takes a record only once all 16 bytes of its slot are written, in slot
order, and its records are checked against the queue model by the completion scoreboard.
check() requires the poller to have taken the same records, byte for byte, in the same order:
a record read at its phase flip with bytes still missing (a record written phase first), or a
stale record whose phase matches the pass (a failed slot left with the next pass's phase),
differs. skip() steps over a slot whose record write failed, as the driver's skip_record().
"""

import hce_queue_model as qm

PHASE_BYTE = 4


class HcePhasePoller:
    """Phase-polling consumer of every completion ring the driver set up."""

    def __init__(self, env):
        self.env = env
        self.index = {}               # queue -> records taken or skipped
        self.taken = {}               # queue -> HceCompletion read at the phase flip
        self.errors = []
        env.wr.listeners.append(self._on_write)

    def _ring(self, q):
        return self.env.driver.rings.get(q)

    def _on_write(self, addr, length, cycle):
        for q, ring in list(self.env.driver.rings.items()):
            if addr >= ring.cq_end or addr + length <= ring.cq_base:
                continue
            self._poll(q, ring)

    def _poll(self, q, ring):
        while True:
            n = self.index.get(q, 0)
            slot = n % ring.cq_size
            phase = 1 if (n // ring.cq_size) % 2 == 0 else 0
            base = ring.cq_base + qm.CPL_BYTES * slot
            if self.env.mem.read(base + PHASE_BYTE, 1)[0] & 1 != phase:
                return
            raw = self.env.mem.read(base, qm.CPL_BYTES)
            self.taken.setdefault(q, []).append(qm.HceCompletion.unpack(raw))
            self.index[q] = n + 1

    def skip(self, q):
        """Software steps over the slot of a failed record write."""
        self.index[q] = self.index.get(q, 0) + 1
        ring = self._ring(q)
        if ring is not None:
            self._poll(q, ring)

    def phase_of(self, q, n):
        """Phase of record n (0-based count over the ring's life) of queue q."""
        return 1 if (n // self._ring(q).cq_size) % 2 == 0 else 0

    def check(self, name):
        """The records taken at their phase flip are the driver's, in order; returns the
        number compared."""
        compared = 0
        driver = {}
        for _, q, rec in self.env.driver.records:
            driver.setdefault(q, []).append(rec)
        for q in sorted(set(driver) | set(self.taken)):
            want = driver.get(q, [])
            got = self.taken.get(q, [])
            for i, (w, g) in enumerate(zip(want, got)):
                compared += 1
                if w != g:
                    self.errors.append(f"{name}: q={q} record {i} read at its phase flip: "
                                       f"{g.describe()}; the whole record is {w.describe()}")
            if len(want) != len(got):
                self.errors.append(f"{name}: q={q}: {len(got)} records taken by phase, "
                                   f"{len(want)} whole records")
        return compared
