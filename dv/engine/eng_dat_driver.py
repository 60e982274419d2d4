"""Driver of one lane of the engine message streams (dat_valid_i[l], dat_ready_o[l], dat_i[l]).

Beats of accepted jobs are sent in order, with random idle cycles before a beat and, where the
configuration asks for them, long idle bursts (never dropping valid once raised). The two lanes
share the packed vectors dat_valid_i and dat_i, so this class only computes its lane's valid
and beat; the environment writes both lanes.
"""

from collections import deque
import random

from pyuvm import uvm_component


class EngDatDriver(uvm_component):

    def build_phase(self):
        self.lane = 0
        self.beats = deque()      # (beat word, item, index)
        self.valid = 0
        self.beat = 0
        self.cfg = None
        self.rng = random.Random(2)
        self.beats_sent = 0
        self.burst = 0            # idle cycles left of a long input gap

    def start(self, dut, cfg, lane):
        self.dut = dut
        self.cfg = cfg
        self.lane = lane
        self.rng = random.Random(cfg.seed * 7 + 2 + lane)

    def push(self, item):
        for i, word in enumerate(item.beats):
            self.beats.append((word, item, i))

    def reset_state(self):
        self.beats.clear()
        self.valid = 0
        self.burst = 0

    def busy(self):
        return bool(self.beats) or self.valid

    def tick(self, cycle, ready_bits):
        if self.valid and (ready_bits >> self.lane) & 1:
            _, item, index = self.beats.popleft()
            if index == 0:
                item.first_beat_cycle = cycle
            if index == len(item.beats) - 1:
                item.last_beat_cycle = cycle
            self.beats_sent += 1
            self.valid = 0
        if not self.valid and self.beats:
            if self.burst:
                self.burst -= 1
            elif self.cfg.dat_burst_prob and self.rng.random() < self.cfg.dat_burst_prob:
                self.burst = self.rng.randint(1, self.cfg.burst_max)
            elif self.cfg.dat_gap_prob == 0.0 or self.rng.random() >= self.cfg.dat_gap_prob:
                self.valid = 1
                self.beat = self.beats[0][0]
