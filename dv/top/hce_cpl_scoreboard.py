"""Completion scoreboard: every completion record against the queue model.

Each record the design writes is checked, field by field, against the queue model's prediction
for the descriptor it names (status, out_bytes, tag, opcode, queue, sq_index) and for the slot
it occupies (phase). A record for a descriptor that has none outstanding (a duplicate or a
spurious record) is an error, and so, at the end of a test, is every descriptor still without a
record: every submitted descriptor gets exactly one completion record.
"""

from pyuvm import uvm_component

from hce_queue_model import STATUS_NAMES


class HceCplScoreboard(uvm_component):
    """Checks completion records; keeps the error list."""

    def build_phase(self):
        self.model = None
        self.errors = []
        self.records = 0
        self.by_status = {}

    def observe(self, q, rec, test_name):
        """Check one record of queue q; returns the model's expectation (or None)."""
        exp, errs = self.model.observe(q, rec)
        self.records += 1
        self.by_status[rec.status] = self.by_status.get(rec.status, 0) + 1
        if errs:
            what = exp.describe() if exp is not None else "no descriptor"
            self.errors.append(f"{test_name}: completion record {rec.describe()} for {what}: "
                               + "; ".join(errs))
        return exp

    def check_all_completed(self, test_name):
        """Every descriptor submitted so far has its record."""
        for q, st in enumerate(self.model.queues):
            for exp in st.outstanding.values():
                self.errors.append(f"{test_name}: no completion record for {exp.describe()}")

    def summary(self):
        parts = [f"{STATUS_NAMES.get(s, hex(s))}={n}" for s, n in sorted(self.by_status.items())]
        return f"{self.records} records ({', '.join(parts)})"
