"""Driver of the engine job port (job_valid_i, job_ready_o, job_i).

Items from the sequencer queue up and are presented one a cycle at most, with random idle
cycles between them. A header counts as accepted on the rising edge where job_valid_i and
job_ready_o are both high; at that edge the item goes to the scoreboard and its stream to the
data driver of its lane, and an OP_MAC item is registered with the key-store responder.
valid is held with a stable payload until accepted (the handshake rule).
"""

from collections import deque
import random

from pyuvm import uvm_analysis_port, uvm_driver

from model import hce_hash_model as hm
from eng_sig import reader


class EngJobDriver(uvm_driver):

    def build_phase(self):
        self.ap = uvm_analysis_port("ap", self)
        self.queue = deque()
        self.dat_drivers = None   # set by the environment: one per lane
        self.key_responder = None
        self.cfg = None
        self.rng = random.Random(1)
        self.valid = 0
        self.valid_driven = 0
        self.accepted = 0
        self.hold = False         # tests stop new headers around abort and reset

    def start(self, dut, cfg):
        self.dut = dut
        self.cfg = cfg
        self.rng = random.Random(cfg.seed * 7 + 1)
        self.job_ready = reader(dut.job_ready_o)

    async def run_phase(self):
        while True:
            item = await self.seq_item_port.get_next_item()
            self.queue.append(item)
            self.seq_item_port.item_done()

    def reset_state(self):
        self.queue.clear()
        self.valid = 0
        self.valid_driven = 0
        self.dut.job_valid_i.value = 0

    def busy(self):
        return bool(self.queue)

    def tick(self, cycle):
        if self.valid and self.job_ready():
            item = self.queue.popleft()
            item.accept_cycle = cycle
            self.accepted += 1
            item.make_beats(self.rng, self.cfg.full_beats)
            self.ap.write(item)
            if item.opcode == hm.OP_MAC:
                self.key_responder.expect(item)
            self.dat_drivers[item.lane].push(item)
            self.valid = 0
        if not self.valid and self.queue and not self.hold:
            if self.rng.random() >= self.cfg.job_gap_prob:
                self.valid = 1
                self.dut.job_i.value = self.queue[0].header()
        if self.valid != self.valid_driven:
            self.dut.job_valid_i.value = self.valid
            self.valid_driven = self.valid
