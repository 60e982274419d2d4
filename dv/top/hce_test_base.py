"""Base of every hce_top test: environment, power-on, cycle watchdog and the final checks.

A test overrides body() and sets max_cycles. The body runs under the cycle watchdog; after it,
every descriptor must have exactly one completion record, and the error lists of the memory
models (protocol and stray writes), the CSR agent, the driver and both scoreboards must be
empty. check_phase raises with the collected errors, which fails the cocotb test.
"""

import logging
import os
import time
from pathlib import Path

import cocotb

from pyuvm import uvm_test

from hce_tb_clock import HceClockCycles, HceTbClock
from hce_top_env import HceTopEnv

MAX_REPORTED = 25
# The group module this simulation runs (test_top.py prints the report file).
GROUP = os.environ.get("COCOTB_TEST_MODULES", "grp_unknown").split(",")[0]
REPORT_FILE = Path.cwd() / f"report_{GROUP}.txt"
# The seed of every random choice of the testbench (the environment derives its generator from
# it and the test's name); a run is repeated by setting HCE_SEED to the printed value.
SEED = os.environ.get("HCE_SEED", "1")


class HceBaseTest(uvm_test):
    """Common set-up and checks; subclasses write body()."""

    max_cycles = 100_000

    def build_phase(self):
        self.env = HceTopEnv("env", self)
        self.failures = []

    def end_of_elaboration_phase(self):
        logging.getLogger("cocotb").setLevel(logging.WARNING)
        self.logger.setLevel(logging.WARNING)

    async def run_phase(self):
        self.raise_objection()
        name = self.get_type_name()
        env = self.env
        try:
            await env.power_on()
            env.driver.test_name = name
            start_cycle = HceTbClock.cycle()
            start_wall = time.monotonic()
            try:
                await env.watchdog.guard(self.body(), self.max_cycles, name)
            finally:
                self.report(f"{name} ({env.cfg.name}): HCE_SEED={SEED}: "
                            f"{HceTbClock.cycle() - start_cycle} aclk cycles of at most "
                            f"{self.max_cycles} in {time.monotonic() - start_wall:.0f} s")
            env.cpl_sb.check_all_completed(name)
        except Exception as exc:  # reported in check_phase with everything else
            self.failures.append(f"{name}: {type(exc).__name__}: {exc}")
        self.drop_objection()

    async def body(self):
        raise NotImplementedError

    def check_phase(self):
        errors = self.failures + self.env.all_errors()
        if errors:
            with REPORT_FILE.open("a") as out:
                out.write("".join(f"{self.get_type_name()} ERROR {e}\n" for e in errors))
            shown = "\n  ".join(errors[:MAX_REPORTED])
            more = f"\n  ... {len(errors) - MAX_REPORTED} more" if len(errors) > MAX_REPORTED \
                else ""
            raise AssertionError(f"{len(errors)} error(s):\n  {shown}{more}")

    # ---- helpers shared by the tests --------------------------------------------------------
    async def setup_queues(self, queues=None, **kwargs):
        env = self.env
        await env.driver.init_global()
        for q in queues if queues is not None else range(env.cfg.num_queues):
            await env.driver.setup_queue(q, **kwargs)

    async def run_traffic(self, jobs, max_batch=4, max_gap=200, max_idle=40_000):
        """Submit jobs[q] (a list of descriptors) on every queue q at once, in random batches
        with random gaps between doorbells, then wait for every record."""
        env = self.env

        async def submitter(q, descs):
            pos = 0
            while pos < len(descs):
                n = env.rng.randint(1, max_batch)
                await env.driver.submit(q, descs[pos:pos + n], max_idle=max_idle)
                pos += n
                if max_gap:
                    await HceClockCycles(env.clk, env.rng.randint(0, max_gap))

        tasks = [cocotb.start_soon(submitter(q, d)) for q, d in jobs.items() if d]
        for task in tasks:
            await task
        await env.driver.wait_all(max_idle=max_idle)

    def report(self, text):
        """A line every run prints (results and measurements), whatever the log level; it
        also goes to the group's report file."""
        print(text, flush=True)
        with REPORT_FILE.open("a") as out:
            out.write(text + "\n")
