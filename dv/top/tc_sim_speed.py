"""Simulation speed of the top-level model: aclk cycles per CPU second under hash traffic.

Twelve random OP_HASH jobs of up to 4 KiB on every queue at once, with random memory latency and
AXI4 backpressure, the bound checkers on. The figure is the aclk cycles simulated during the
traffic divided by the CPU time of the simulation process over the same span (the Verilator
model and the Python testbench run in one process), printed as
`PERF top_aclk_cycles_per_cpu_s <value> cycles/s limit none` (no limit: it sizes the test
budgets and the cycle watchdogs). Digests and records are checked as in every test.
"""

import time

import hce_queue_model as qm
from hce_tb_clock import HceTbClock
from hce_test_base import HceBaseTest


class HceSimSpeedTest(HceBaseTest):
    """aclk cycles per CPU second of the model under traffic."""

    max_cycles = 150_000

    async def body(self):
        env = self.env
        cfg = env.cfg
        env.set_latency(read=(0, 30), write=(0, 20))
        env.set_backpressure(0.2)
        await self.setup_queues(sq_log2=3, cq_log2=3)
        jobs = {q: [env.gen.random_hash_job(qm.HASH_MODES, max_len=4096) for _ in range(12)]
                for q in range(cfg.num_queues)}
        start_cycle = HceTbClock.cycle()
        start_cpu = time.process_time()
        await self.run_traffic(jobs)
        cpu = time.process_time() - start_cpu
        cycles = HceTbClock.cycle() - start_cycle
        if cpu <= 0:
            raise AssertionError(f"no CPU time measured over {cycles} aclk cycles")
        self.report(f"{self.get_type_name()} ({cfg.name}): {cycles} aclk cycles in {cpu:.1f} s "
                    f"of CPU, {env.cpl_sb.summary()}")
        self.report(f"PERF top_aclk_cycles_per_cpu_s {cycles / cpu:.0f} cycles/s limit none")
