"""Key-store responder on the engine key port (key_req_*, key_rsp_*).

Accepts key requests with random key_req_ready_i and answers each with one key_rsp_t pulse
after a random latency, in request order (the key-store contract). Requests are matched, in
order, with the OP_MAC job lanes the engine accepted: the request's slot, mode, lane and job
identity (queue, sq_index; kind FETCH, gen 0) must be that job's, and the response carries the
job's key (byte 0 in bits 7:0) and key status.
A request with no MAC job waiting, or with other fields, is an error. After an abort the
engine may or may not still fetch the keys of the aborted jobs: their entries become optional
and are skipped when a request does not match them.
"""

from collections import deque
import random

from pyuvm import uvm_component

from model import hce_hash_model as hm
from eng_sig import reader
from eng_types import KEY_REQ, KEY_RSP


class EngKeyResponder(uvm_component):

    def build_phase(self):
        self.expected = deque()   # OP_MAC items accepted by the engine, not yet requested
        self.responses = deque()  # (cycle, packed response)
        self.errors = []
        self.ready = 0
        self.rsp_valid = 0
        self.requests = 0
        self.cfg = None
        self.rng = random.Random(3)

    def start(self, dut, cfg):
        self.dut = dut
        self.cfg = cfg
        self.rng = random.Random(cfg.seed * 7 + 5)
        self.req_valid = reader(dut.key_req_valid_o)
        self.req = reader(dut.key_req_o)

    def expect(self, item):
        self.expected.append([item, False])

    def abort(self):
        """Abort: the key requests still owed by accepted jobs may never come."""
        for entry in self.expected:
            entry[1] = True

    @staticmethod
    def _fields(item):
        # The job's identity names it to the key store; every OP_MAC job fetches (kind 0).
        return {"slot": item.key_slot, "mode": item.mode, "lane": item.lane, "queue": item.queue,
                "sq_index": item.sq_index, "kind": 0, "gen": 0}

    def reset_state(self):
        self.expected.clear()
        self.responses.clear()
        self.ready = 0
        self.rsp_valid = 0
        self.dut.key_req_ready_i.value = 0
        self.dut.key_rsp_valid_i.value = 0

    def busy(self):
        return bool(self.responses)

    def _answer(self, cycle, req):
        while self.expected and self.expected[0][1] and \
                self._fields(self.expected[0][0]) != req:
            self.expected.popleft()
        if not self.expected:
            self.errors.append(f"cycle {cycle}: key request {req} with no MAC job waiting")
            key, klen, status = b"", 0, hm.ST_KEY_EMPTY
        else:
            item = self.expected.popleft()[0]
            want = self._fields(item)
            if req != want:
                self.errors.append(f"cycle {cycle}: key request {req}, expected {want} for "
                                   f"{item.convert2string()}")
            key, klen, status = item.key, len(item.key), item.key_status
        if status != hm.ST_OK:
            key, klen = b"", 0  # the key store sends zero with an error status
        word = KEY_RSP.pack(key=int.from_bytes(key, "little"), len=klen, status=status,
                            lane=req["lane"])
        lat = self.rng.randint(self.cfg.key_latency_min, self.cfg.key_latency_max)
        at = cycle + lat
        if self.responses and at <= self.responses[-1][0]:
            at = self.responses[-1][0] + 1
        self.responses.append((at, word))

    def tick(self, cycle):
        if self.ready and self.req_valid():
            self.requests += 1
            self._answer(cycle, KEY_REQ.unpack(self.req()))
        ready = 0 if self.rng.random() < self.cfg.key_req_stall_prob else 1
        if ready != self.ready:
            self.dut.key_req_ready_i.value = ready
            self.ready = ready
        # Response pulse: valid for one cycle, no ready (the key store never waits).
        rsp = 0
        if self.responses and self.responses[0][0] <= cycle:
            _, word = self.responses.popleft()
            self.dut.key_rsp_i.value = word
            rsp = 1
        if rsp != self.rsp_valid:
            self.dut.key_rsp_valid_i.value = rsp
            self.rsp_valid = rsp
