"""Aborts of session parts swept cycle by cycle over the whole part (hce_sess_tb).

Written from the programming model ("Multi-part sessions", "What a failed part does to the
slot", "Abort") and the context store microarchitecture ("Abort of a part"): a part hit by
CTRL.ABORT (the engine's lane 0 abort) or by a disable of its queue ends either ST_ABORTED,
with the slot as it was before the part, or ST_OK, with the part's whole effect in the slot;
no other status, no checker firing. Each scenario first runs its part without an abort to
measure its length in cycles, then once per cycle of that length with the abort (or the queue
abort of the part's queue) pulsed that many cycles after the part's header handshake. After
each part the slot is probed with the next part that the part's status implies (an OP_FINAL or
OP_SQUEEZE whose output is checked against hashlib over the parts that took effect, or a part
that must find the slot empty), followed by a one-shot job of another mode on the same engine.
Scenarios: OP_INIT and OP_UPDATE that absorb no whole block (no core pass) and ones that do,
OP_FINAL with and without FLAG_KEEP_CTX, OP_SQUEEZE with and without it, OP_CLEAR; each with
the state kept in the core (every delay) and with it restored from the slot (a one-shot job
between the setup and the part; every third delay, offset by the seed, so that seeds 1 to 3
together cover every delay). CTRL.ABORT here; dv/ctx/sess_qabort_tests.py runs the same
sweeps with queue aborts. Prints its seed (HCE_SEED); cycle watchdog per step.
"""

import os
import random
from collections import namedtuple


import cocotb
from cocotb.triggers import FallingEdge, ReadOnly, RisingEdge

from sess_tests import OP_CLEAR, OP_FINAL, OP_HASH, OP_INIT, OP_SQUEEZE, OP_UPDATE, ST_OK, \
    ST_CTX_INVALID, expected, started

from eng_types import ENG_JOB  # noqa: E402  (dv/engine is on sys.path through sess_tests)
from model import hce_hash_model as hm  # noqa: E402

ST_ABORTED = 0x3F
STEP_LIMIT = 20000  # cycles for one step's statuses: a hang shows well before it
OTHER = {hm.MODE_SHA256: hm.MODE_SHA512}  # the one-shot job's mode: another family
SLOT = 1  # the slot of every scenario


def _msg(rng, n):
    return bytes(rng.getrandbits(8) for _ in range(n))


def _other_mode(mode):
    return OTHER.get(mode, hm.MODE_SHA256)


class Step:
    """One part with what it must give: status and output (None: not checked)."""

    def __init__(self, opcode, mode, msg=b"", out_len=0, keep=0, status=ST_OK, out=None):
        self.args = (opcode, mode, msg, out_len, keep)
        self.status = status
        self.out = out


# Setup parts, the timed part and the probe that each outcome of the timed part implies:
# ok_probe / ab_probe follow an ST_OK / ST_ABORTED end of the timed part; ok_out is the timed
# part's output when it ends ST_OK (None: it writes none).
Scenario = namedtuple("Scenario", "name setup timed ok_out ok_probe ab_probe")


def scenarios(rng):
    """The parts swept, with fresh messages each time (so that a stale state shows)."""
    s128, s256, sha = hm.MODE_SHAKE128, hm.MODE_SHAKE256, hm.MODE_SHA256
    out = []
    # OP_UPDATE with no whole block: 285 bytes leave 117 in the partial block, 25 more make 142.
    m0, m1, m2 = _msg(rng, 285), _msg(rng, 25), _msg(rng, 5)
    out.append(Scenario(
        "update_nocore", [Step(OP_INIT, s128, m0)], Step(OP_UPDATE, s128, m1), None,
        [Step(OP_FINAL, s128, m2, 32, out=expected(s128, m0 + m1 + m2, 32))],
        [Step(OP_FINAL, s128, m2, 32, out=expected(s128, m0 + m2, 32))]))
    # OP_UPDATE with core passes (SHA-256: 10 + 200 bytes, three blocks).
    m0, m1, m2 = _msg(rng, 10), _msg(rng, 200), _msg(rng, 7)
    out.append(Scenario(
        "update_core", [Step(OP_INIT, sha, m0)], Step(OP_UPDATE, sha, m1), None,
        [Step(OP_FINAL, sha, m2, out=expected(sha, m0 + m1 + m2, 0))],
        [Step(OP_FINAL, sha, m2, out=expected(sha, m0 + m2, 0))]))
    # OP_INIT over a session in the squeeze state, with no whole block and with one.
    for name, n in (("init_nocore", 30), ("init_core", 321)):
        mx, my, m1, m2 = _msg(rng, 40), _msg(rng, 3), _msg(rng, n), _msg(rng, 9)
        old = expected(s128, mx + my, 60 + 48)
        out.append(Scenario(
            name, [Step(OP_INIT, s128, mx), Step(OP_FINAL, s128, my, 60, 1, out=old[:60])],
            Step(OP_INIT, s128, m1), None,
            [Step(OP_FINAL, s128, m2, 32, out=expected(s128, m1 + m2, 32))],
            [Step(OP_SQUEEZE, s128, b"", 48, out=old[60:])]))
    # OP_FINAL with FLAG_KEEP_CTX, then OP_SQUEEZE; without the flag the slot ends empty.
    m0, m1, m3 = _msg(rng, 200), _msg(rng, 100), _msg(rng, 3)
    full = expected(s128, m0 + m1, 202)
    out.append(Scenario(
        "final_keep", [Step(OP_INIT, s128, m0)], Step(OP_FINAL, s128, m1, 138, 1), full[:138],
        [Step(OP_SQUEEZE, s128, b"", 64, out=full[138:])],
        [Step(OP_FINAL, s128, m3, 40, out=expected(s128, m0 + m3, 40))]))
    m0, m1, m3 = _msg(rng, 100), _msg(rng, 50), _msg(rng, 5)
    out.append(Scenario(
        "final_nokeep", [Step(OP_INIT, sha, m0)], Step(OP_FINAL, sha, m1),
        expected(sha, m0 + m1, 0),
        [Step(OP_UPDATE, sha, m3, status=ST_CTX_INVALID)],
        [Step(OP_FINAL, sha, m3, out=expected(sha, m0 + m3, 0))]))
    # OP_SQUEEZE with and without FLAG_KEEP_CTX from position 10 of a SHAKE256 rate block.
    for name, keep in (("squeeze_keep", 1), ("squeeze_nokeep", 0)):
        m0 = _msg(rng, 50)
        full = expected(s256, m0, 10 + 150 + 20)
        setup = [Step(OP_INIT, s256, m0), Step(OP_FINAL, s256, b"", 10, 1, out=full[:10])]
        ok_probe = ([Step(OP_SQUEEZE, s256, b"", 20, out=full[160:])] if keep else
                    [Step(OP_SQUEEZE, s256, b"", 20, status=ST_CTX_INVALID)])
        out.append(Scenario(
            name, setup, Step(OP_SQUEEZE, s256, b"", 150, keep), full[10:160], ok_probe,
            [Step(OP_SQUEEZE, s256, b"", 20, out=full[10:30])]))
    # OP_CLEAR of a session in the squeeze state: ST_OK only if the slot is empty after it.
    m0, m1 = _msg(rng, 80), _msg(rng, 17)
    full = expected(s128, m0 + m1, 56 + 64)
    out.append(Scenario(
        "clear", [Step(OP_INIT, s128, m0), Step(OP_FINAL, s128, m1, 56, 1, out=full[:56])],
        Step(OP_CLEAR, 0), None,
        [Step(OP_SQUEEZE, s128, b"", 64, status=ST_CTX_INVALID)],
        [Step(OP_SQUEEZE, s128, b"", 64, out=full[56:])]))
    return out


class Bench:
    """The session bench's engine driver with a timed abort and per-step checks."""

    def __init__(self, dut, rng, eng):
        self.dut = dut
        self.rng = rng
        self.eng = eng
        self.errors = []
        self.outcomes = {}
        self.round_seed = rng.getrandbits(32)  # the driver's backpressure in each timed part

    async def run_steps(self, steps, what):
        """Submit steps on SLOT, wait for their statuses, check statuses and outputs."""
        eng = self.eng
        first = len(eng.jobs)
        out_base = len(eng.outputs)
        for step in steps:
            opcode, mode, msg, out_len, keep = step.args
            eng.submit(opcode, mode, SLOT, msg, out_len, keep)
        await eng.drain(STEP_LIMIT)
        outs = iter(eng.outputs[out_base:])
        for k, step in enumerate(steps):
            got = eng.statuses[first + k]["status"]
            if got != step.status:
                self.errors.append(f"{what}: step {k} opcode {step.args[0]:#x}: status "
                                   f"{got:#x}, expected {step.status:#x}")
            if step.out is not None and got == ST_OK:
                data = next(outs, None)
                if data != step.out:
                    self.errors.append(f"{what}: step {k} opcode {step.args[0]:#x}: output "
                                       f"{data.hex() if data else None} != {step.out.hex()}")

    async def _pulse(self, target, delay, queue):
        """Pulse the abort (queue is None) or the queue abort `delay` cycles after the
        handshake of the header with sq_index `target`; returns that cycle."""
        dut = self.dut
        while True:
            await FallingEdge(dut.clk_i)
            await ReadOnly()
            if int(dut.job_valid_i.value) and int(dut.job_ready_o.value) and \
                    ENG_JOB.get(int(dut.job_i.value), "sq_index") == target:
                break
        start = self.eng.cycle
        if delay is None:
            return start
        for _ in range(delay):
            await FallingEdge(dut.clk_i)
        if queue is None:
            dut.abort_i.value = 1
        else:
            dut.qabort_i.value = 1 << queue
        await FallingEdge(dut.clk_i)
        dut.abort_i.value = 0
        dut.qabort_i.value = 0
        return start

    async def timed(self, sc, delay, queue_abort, restore):
        """One round: setup, the timed part with its abort, the probe; returns the part's
        status and its length in cycles (header handshake to status)."""
        eng = self.eng
        what = f"{sc.name} {'queue abort' if queue_abort else 'abort'} at {delay}" \
               f"{' restored' if restore else ''}"
        opcode, mode, msg, out_len, keep = sc.timed.args
        other = _other_mode(mode or hm.MODE_SHAKE128)
        steps = list(sc.setup)
        if restore:
            m = _msg(self.rng, 70)
            steps.append(Step(OP_HASH, other, m, out=expected(other, m, 0)))
        await self.run_steps(steps, f"{what}: setup")
        idx = len(eng.jobs)
        queue = idx % 8
        out_base = len(eng.outputs)
        # The same backpressure and stream gaps from here in every round of a sweep, so that
        # a delay lands on the same cycle of the part as in the round without an abort.
        eng.rng = random.Random(self.round_seed)
        pulse = cocotb.start_soon(self._pulse(idx & 0xFFFF, delay,
                                              queue if queue_abort else None))
        eng.submit(opcode, mode, SLOT, msg, out_len, keep)
        start = await pulse
        while len(eng.statuses) <= idx:
            await RisingEdge(self.dut.clk_i)
            if eng.cycle - start > STEP_LIMIT:
                raise AssertionError(f"{what}: cycle watchdog, no status after {STEP_LIMIT} "
                                     f"cycles")
        length = eng.cycle - start
        await eng.drain(STEP_LIMIT)
        status = eng.statuses[idx]["status"]
        if status == ST_OK:
            if sc.ok_out is not None:
                data = eng.outputs[out_base] if len(eng.outputs) > out_base else None
                if data != sc.ok_out:
                    self.errors.append(f"{what}: the part's output "
                                       f"{data.hex() if data else None} != {sc.ok_out.hex()}")
            probe = sc.ok_probe
        elif status == ST_ABORTED:
            probe = sc.ab_probe
        else:
            self.errors.append(f"{what}: the part ended with status {status:#x}")
            probe = []
        key = "ok" if status == ST_OK else f"{status:#x}"
        self.outcomes[key] = self.outcomes.get(key, 0) + 1
        m = _msg(self.rng, 70)
        probe = list(probe) + [Step(OP_HASH, other, m, out=expected(other, m, 0))]
        await self.run_steps(probe, f"{what}: probe")
        return status, length


async def sweep(dut, name, queue_abort, salt):
    """Every abort delay over the part `name`, state kept and restored."""
    rng, eng = await started(dut, f"sess_abort {name}", salt)
    bench = Bench(dut, rng, eng)
    seed = int(os.environ.get("HCE_SEED", "1"), 0)
    for restore in (False, True):
        sc = next(s for s in scenarios(rng) if s.name == name)
        status, length = await bench.timed(sc, None, queue_abort, restore)
        assert status == ST_OK, f"{name}: the part without an abort ended {status:#x}"
        for delay in range(1, length + 3):
            if restore and (delay + seed) % 3:
                continue
            sc = next(s for s in scenarios(rng) if s.name == name)
            await bench.timed(sc, delay, queue_abort, restore)
            if len(bench.errors) > 10:
                break
    assert not bench.errors, "\n".join(bench.errors[:12])
    print(f"sess_abort {name} ({'queue abort' if queue_abort else 'abort'}): outcomes "
          f"{bench.outcomes} in {eng.cycle} cycles")


def make_test(name, queue_abort, salt):
    """A cocotb test of one scenario's sweep."""
    async def body(dut):
        await sweep(dut, name, queue_abort, salt)
    body.__name__ = f"sess_{'qabort' if queue_abort else 'abort'}_{name}"
    body.__qualname__ = body.__name__
    body.__doc__ = f"{'Queue abort' if queue_abort else 'CTRL.ABORT'} swept over {name}."
    return cocotb.test(timeout_time=4000, timeout_unit="ms")(body)


NAMES = ("update_nocore", "update_core", "init_nocore", "init_core", "final_keep",
         "final_nokeep", "squeeze_keep", "squeeze_nokeep", "clear")

for _k, _n in enumerate(NAMES):
    globals()[f"sess_abort_{_n}"] = make_test(_n, False, 40 + _k)
