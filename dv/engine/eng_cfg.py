"""Knobs of the engine testbench: stall and backpressure rates, key latency, beat shapes."""

from dataclasses import dataclass


@dataclass
class EngCfg:
    """Per-test settings read by the agents every cycle; tests change them between phases."""
    seed: int = 1
    dat_gap_prob: float = 0.2      # chance that a data lane inserts an idle cycle before a beat
    job_gap_prob: float = 0.1      # chance of an idle cycle before presenting a job header
    out_stall_prob: float = 0.2    # chance that out_ready_i is low in a cycle
    sts_stall_prob: float = 0.2    # chance that sts_ready_i is low in a cycle
    key_req_stall_prob: float = 0.2  # chance that key_req_ready_i is low in a cycle
    out_burst_prob: float = 0.0    # chance a cycle starts a long out_ready_i low burst
    dat_burst_prob: float = 0.0    # chance a data lane starts a long idle burst before a beat
    burst_max: int = 300           # longest burst, cycles (lengths uniform from 1)
    key_latency_min: int = 1       # cycles from key request to response
    key_latency_max: int = 12
    full_beats: bool = False       # every data beat carries 8 bytes except the last
    drain_timeout: int = 20000     # cycles without any handshake that count as a hang

    def no_stalls(self):
        self.dat_gap_prob = 0.0
        self.job_gap_prob = 0.0
        self.out_stall_prob = 0.0
        self.sts_stall_prob = 0.0
        self.key_req_stall_prob = 0.0
        self.key_latency_min = 1
        self.key_latency_max = 1
        self.full_beats = True
