"""Scoreboard of the engine: every output byte and every status against the reference model.

Each accepted job lane becomes an entry holding the model's expected bytes and status. An
output packet of lane l belongs to the oldest entry of lane l that has neither output nor
status yet; a status of lane l to the oldest entry of lane l with no status. Lanes are matched
separately because the two lanes of a dual-lane pair may finish in either order; within a lane
the engine keeps job order. A status must follow its lane's output, carry the job's id, core
and lane, the expected status and the number of bytes sent. Faults injected by a test (abort,
key zeroization) change the expectation of the entries they hit through `expect_status`,
an abort while an output is open through `expect_cut`. Every beat of the open output packet
is also checked as it comes (`write_beat`): the first byte past the entry's expected length is
an error at once, and `runaway` is set once the packet runs RUNAWAY_BYTES past it, so that the
test ends instead of waiting for a `last` that may never come.
"""

from pyuvm import uvm_component, uvm_subscriber

from model import hce_hash_model as hm
from eng_sb_entry import EngEntry

RUNAWAY_BYTES = 4096  # output bytes past the expected length that end the test
RAS_SRC_BANK = 8  # ras_src_e of the state bank; the parity groups follow it in INJ_PAR order
RAS_SRC_CAPTURE = 13


def _hex_window(data, at, width=32):
    lo = max(0, at - 8)
    return data[lo:lo + width].hex()


class EngScoreboard(uvm_component):

    def build_phase(self):
        self.job_export = uvm_subscriber.uvm_AnalysisImp("job_export", self, self.write_job)
        self.out_export = uvm_subscriber.uvm_AnalysisImp("out_export", self, self.write_out)
        self.sts_export = uvm_subscriber.uvm_AnalysisImp("sts_export", self, self.write_sts)
        self.beat_export = uvm_subscriber.uvm_AnalysisImp("beat_export", self,
                                                          self.write_beat)
        self.open_pkt = None      # the output packet write_beat is checking
        self.open_limit = 0       # its expected length
        self.open_over = False    # a byte past the limit was flagged
        self.runaway = False
        self.core = 0
        self.entries = []
        self.done = []
        self.errors = []
        self.jobs = 0

    def error(self, msg):
        self.errors.append(msg)
        self.logger.error(msg)

    def pending(self):
        return [e for e in self.entries if e.sts is None]

    def write_job(self, item):
        self.entries.append(EngEntry(item, self.jobs))
        self.jobs += 1

    def expect_status(self, entries, status, src=None):
        """Injected fault: these entries end with `status` and send no output; `src`, where
        given, is the RAS source that a parity status must name."""
        for e in entries:
            e.exp_status = status
            e.exp_data = b""
            e.exp_src = src

    def expect_cut(self, entry, bytes_before):
        """Abort while `entry`'s output is open after `bytes_before` bytes: the stream must
        still end with a last beat; the bytes before the abort are the expected ones, and
        after the one beat that may already have been offered at the abort (the handshake
        holds it), every byte is zero (no engine data after an abort; the architecture
        specification's abort rule). The status is ST_ABORTED; its byte count is not
        checked, as the engine interface leaves it open."""
        entry.exp_status = hm.ST_ABORTED
        entry.cut = bytes_before

    def output_entry(self, lane):
        """The entry that the next output packet of `lane` belongs to."""
        return next((e for e in self.entries
                     if e.lane == lane and e.out is None and e.sts is None), None)

    def flush(self):
        """Reset of the engine: every entry in flight is forgotten."""
        self.done.extend(e for e in self.entries if e.sts is not None)
        self.entries = []
        self.open_pkt = None

    def write_beat(self, pkt):
        """The open output packet after one more beat: flag the first byte past the expected
        length of the entry it belongs to (no entry: every byte is past it)."""
        if pkt is not self.open_pkt:
            self.open_pkt = pkt
            entry = self.output_entry(pkt.lane)
            self.open_limit = len(entry.exp_data) if entry is not None else 0
            self.open_over = False
        n = len(pkt.data)
        if n <= self.open_limit:
            return
        if not self.open_over:
            self.open_over = True
            entry = self.output_entry(pkt.lane)
            who = entry.describe() if entry is not None else "no job lane waiting for output"
            self.error(f"cycle {pkt.last_cycle}: lane {pkt.lane} output byte {self.open_limit} "
                       f"is past the expected length of {self.open_limit} bytes ({who})")
        if n > self.open_limit + RUNAWAY_BYTES:
            self.runaway = True

    def write_out(self, pkt):
        entry = next((e for e in self.entries
                      if e.lane == pkt.lane and e.out is None and e.sts is None), None)
        data = bytes(pkt.data)
        if entry is None:
            self.error(f"cycle {pkt.last_cycle}: {len(data)} output bytes on lane {pkt.lane} "
                       f"with no job lane waiting for output")
            return
        entry.out = data
        entry.out_first_cycle = pkt.first_cycle
        entry.out_last_cycle = pkt.last_cycle
        if entry.cut is not None:
            self._check_cut(entry, data, pkt.last_cycle)
            return
        if not entry.exp_data:
            self.error(f"cycle {pkt.last_cycle}: {entry.describe()}: {len(data)} output bytes "
                       f"where none are due (expected status {entry.exp_status:#04x})")
            return
        if data != entry.exp_data:
            at = next((i for i, (a, b) in enumerate(zip(data, entry.exp_data)) if a != b),
                      min(len(data), len(entry.exp_data)))
            self.error(f"cycle {pkt.last_cycle}: {entry.describe()}: output differs from byte "
                       f"{at}: got {len(data)} bytes ..{_hex_window(data, at)}.., expected "
                       f"{len(entry.exp_data)} bytes ..{_hex_window(entry.exp_data, at)}..")

    def _check_cut(self, entry, data, cycle):
        n = entry.cut
        held = n + 8  # the beat offered at the abort may still carry engine data
        if data[:n] != entry.exp_data[:n]:
            self.error(f"cycle {cycle}: {entry.describe()}: the {n} output bytes sent before "
                       f"the abort differ from the expected ones")
        if len(data) > len(entry.exp_data):
            self.error(f"cycle {cycle}: {entry.describe()}: {len(data)} output bytes after an "
                       f"abort, more than the {len(entry.exp_data)} of the whole output")
        tail = data[held:]
        if any(tail):
            at = held + next(i for i, b in enumerate(tail) if b)
            self.error(f"cycle {cycle}: {entry.describe()}: output byte {at} is not zero, "
                       f"{at - n} bytes after an abort at byte {n}")

    def write_sts(self, sts):
        entry = next((e for e in self.entries if e.lane == sts["lane"] and e.sts is None), None)
        if entry is None:
            self.error(f"cycle {sts['cycle']}: status {sts} with no job lane in flight")
            return
        entry.sts = sts
        exp_bytes = len(entry.exp_data)
        item = entry.item
        problems = []
        if entry.exp_data and entry.out is None:
            problems.append("status before any output")
        if sts["status"] != entry.exp_status:
            problems.append(f"status {sts['status']:#04x}, expected {entry.exp_status:#04x}")
        if entry.cut is None and sts["out_bytes"] != exp_bytes:
            problems.append(f"out_bytes {sts['out_bytes']}, expected {exp_bytes}")
        if (sts["queue"], sts["sq_index"]) != (item.queue, item.sq_index):
            problems.append(f"id {sts['queue']}/{sts['sq_index']}")
        if sts["core"] != self.core:
            problems.append(f"core {sts['core']}, expected {self.core}")
        # ST_STATE_PARITY names its parity group's RAS source (BANK 8 to CAPTURE 13; RAS unit
        # microarchitecture, "Error sources"); only it and ST_ECC_STACK (a tree job, never sent
        # here) name a failing word.
        if sts["status"] == hm.ST_STATE_PARITY:
            if entry.exp_src is not None and sts["err_src"] != entry.exp_src:
                problems.append(f"err_src {sts['err_src']}, expected {entry.exp_src}")
            elif not RAS_SRC_BANK <= sts["err_src"] <= RAS_SRC_CAPTURE:
                problems.append(f"err_src {sts['err_src']}, expected a parity group's source")
        elif sts["err_src"] != 0 or sts["err_addr"] != 0:
            problems.append(f"err_src {sts['err_src']} err_addr {sts['err_addr']}, expected 0")
        if problems:
            self.error(f"cycle {sts['cycle']}: {entry.describe()}: " + "; ".join(problems))
        # Completed entries leave the front of the list so that matching stays cheap.
        while self.entries and self.entries[0].sts is not None and \
                (self.entries[0].out is not None or not self.entries[0].exp_data):
            self.done.append(self.entries.pop(0))

    def check_phase(self):
        for e in self.pending():
            self.error(f"{e.describe()}: no status at the end of the test")
        if self.errors:
            shown = "\n".join(self.errors[:20])
            raise AssertionError(f"{len(self.errors)} scoreboard errors:\n{shown}")

    def summary(self):
        ok = sum(1 for e in self.done if e.exp_status == hm.ST_OK)
        return f"{len(self.done)} job lanes checked, {ok} with output"
