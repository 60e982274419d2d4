"""Shared helpers of the common-cell unit tests: clocks, reset, parameter access.

Expected values in these tests come from the rules of the common-cell interface, written into
each test's Python model; nothing is read from the design under test except its ports.
"""

import os
import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import Timer, RisingEdge


def param(dut, name, default=None):
    """Return a top-level parameter: from the environment (HCE_P_<name>) or the simulator."""
    env = os.environ.get(f"HCE_P_{name}")
    if env is not None:
        return int(env, 0)
    try:
        return int(getattr(dut, name).value)
    except (AttributeError, ValueError, TypeError):
        if default is None:
            raise
        return default


def rng_for(dut, salt=0):
    """A random generator seeded from the simulation seed, so that a run can be repeated."""
    seed = int(os.environ.get("RANDOM_SEED", getattr(cocotb, "RANDOM_SEED", 1)))
    return random.Random(seed * 7919 + salt)


class JitterClock:
    """A clock whose half periods are period/2 +- jitter, drawn at random every half period.

    The period and jitter (in ps) may be changed while it runs.
    """

    def __init__(self, signal, period_ps, jitter_ps=0, rng=None):
        self.signal = signal
        self.period_ps = period_ps
        self.jitter_ps = jitter_ps
        self.rng = rng or random.Random(1)
        self.task = None

    def start(self):
        self.task = cocotb.start_soon(self._run())
        return self.task

    def _half(self):
        half = self.period_ps // 2
        if self.jitter_ps:
            half += self.rng.randint(-self.jitter_ps, self.jitter_ps)
        return max(half, 50)

    async def _run(self):
        self.signal.value = 0
        while True:
            await Timer(self._half(), unit="ps")
            self.signal.value = 1
            await Timer(self._half(), unit="ps")
            self.signal.value = 0


async def reset(dut, clk, rst, cycles=3):
    """Hold the active-low reset `rst` for `cycles` rising edges of `clk`."""
    rst.value = 0
    for _ in range(cycles):
        await RisingEdge(clk)
    await Timer(100, unit="ps")
    rst.value = 1


def known(value):
    """True when a LogicArray has no X or Z bit."""
    return value.is_resolvable


async def start_clock(clk, rst, period_ns=10):
    """Hold `rst` low, then start `clk` low so that the inputs set next precede its first edge.

    The bound checkers are disabled only while the reset is low: nothing may reach a clock
    edge with the reset high and the inputs at their random initial values.
    """
    rst.value = 0
    await Timer(1, unit="ns")
    cocotb.start_soon(Clock(clk, period_ns, unit="ns").start(start_high=False))
