"""Monitor of the engine completion status port (sts_valid_o, sts_ready_i, sts_o).

Drives sts_ready_i low at random and sends each accepted eng_sts_t, as a dict of its fields
with the cycle of acceptance, to the analysis port.
"""

import random

from pyuvm import uvm_analysis_port, uvm_component

from eng_sig import reader
from eng_types import ENG_STS


class EngStsMonitor(uvm_component):

    def build_phase(self):
        self.ap = uvm_analysis_port("ap", self)
        self.ready = 0
        self.count = 0
        self.cfg = None
        self.rng = random.Random(5)

    def start(self, dut, cfg):
        self.dut = dut
        self.cfg = cfg
        self.rng = random.Random(cfg.seed * 7 + 6)
        self.sts_valid = reader(dut.sts_valid_o)
        self.sts = reader(dut.sts_o)

    def reset_state(self):
        self.ready = 0
        self.dut.sts_ready_i.value = 0

    def tick(self, cycle):
        if self.ready and self.sts_valid():
            sts = ENG_STS.unpack(self.sts())
            sts["cycle"] = cycle
            self.count += 1
            self.ap.write(sts)
        if self.cfg.sts_stall_prob == 0.0:
            ready = 1
        else:
            ready = 0 if self.rng.random() < self.cfg.sts_stall_prob else 1
        if ready != self.ready:
            self.dut.sts_ready_i.value = ready
            self.ready = ready
