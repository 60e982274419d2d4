"""Base of every hce_top test: environment, power-on, cycle watchdog and the final checks.

A test overrides body() and sets max_cycles. The body runs under the cycle watchdog; after it,
every descriptor must have exactly one completion record, and the error lists of the memory
models (protocol and stray writes), the CSR agent, the driver and both scoreboards must be
empty. check_phase raises with the collected errors, which fails the cocotb test.

Report lines go to stdout and to the group's report file, each under its test's name
(`<test>\t<text>`), which dv/top/test_top.py reads per case. A line
`PERF <metric> <value> <unit> limit <limit>` is a measurement against the specification's
limit: a missed limit is an error of the test (PERF_AT_LEAST lists the units whose limit is a
floor; every other limit is a ceiling), `limit none` has no limit, and a PERF line that names
a limit in any other form is an error too (a check that cannot be read fails).
"""

import logging
import os
import re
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
# A measurement line and the units whose limit is a floor (a rate or a count of cases run).
PERF_RE = re.compile(r"^PERF (\S+) (-?[0-9.]+) (\S+) limit (\S+)$")
PERF_AT_LEAST = ("percent", "cases")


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
        # hce_sim names the running test when a simulation ends without results.
        print(f"HCE_CASE_START {name}", flush=True)
        try:
            await env.power_on()
            env.driver.test_name = name
            start_cycle = HceTbClock.cycle()
            start_wall = time.monotonic()
            start_cpu = time.process_time()
            try:
                await env.watchdog.guard(self.body(), self.max_cycles, name)
            finally:
                cycles = HceTbClock.cycle() - start_cycle
                cpu = time.process_time() - start_cpu
                self.report(f"{name} ({env.cfg.name}): HCE_SEED={SEED}: {cycles} aclk cycles "
                            f"of at most {self.max_cycles} in {time.monotonic() - start_wall:.0f}"
                            f" s, {cpu:.0f} s CPU ({cycles / max(cpu, 1e-3):.0f} aclk cycles "
                            f"per CPU second)")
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
                out.write("".join(f"{self.get_type_name()}\tERROR {line}\n" for e in errors
                                  for line in str(e).splitlines()))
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
        also goes to the group's report file under the test's name. A PERF line's limit is
        checked here (see the module's description)."""
        print(text, flush=True)
        with REPORT_FILE.open("a") as out:
            out.write("".join(f"{self.get_type_name()}\t{line}\n" for line in text.splitlines()))
        if text.startswith("PERF "):
            error = perf_error(text)
            if error is not None:
                self.failures.append(f"{self.get_type_name()}: {error}")


def perf_error(line):
    """The error of a PERF line whose limit is missed or cannot be read, else None."""
    match = PERF_RE.match(line)
    if match is None:
        if re.search(r"\blimit\b\s*[-0-9]", line):
            return f"PERF line not in the form `PERF <metric> <value> <unit> limit <limit>`: {line}"
        return None
    metric, value, unit, limit = match.groups()
    if limit == "none":
        return None
    try:
        value_f, limit_f = float(value), float(limit.replace(",", ""))
    except ValueError:
        return f"PERF line with a limit that is not a number: {line}"
    if unit in PERF_AT_LEAST:
        if value_f < limit_f:
            return f"{metric} is {value} {unit}, the limit is at least {limit}"
    elif value_f > limit_f:
        return f"{metric} is {value} {unit}, the limit is at most {limit}"
    return None
