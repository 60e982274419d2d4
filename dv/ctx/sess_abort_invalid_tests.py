"""CTRL.ABORT swept over a session part whose restore fails (hce_sess_tb).

Written from the programming model ("Multi-part sessions", "Abort") and the context store
microarchitecture ("Abort of a part"): an OP_UPDATE or OP_FINAL on a slot that holds no session
has its restore answered ST_CTX_INVALID and changes nothing. With CTRL.ABORT (the engine's
lane 0 abort) pulsed in any cycle of that part, from the header handshake to past its status,
including the cycle in which the session control hands the part's header to the framing unit,
the part ends ST_CTX_INVALID or ST_ABORTED, the slot stays empty, and the engine goes on: the
next part on the slot (OP_UPDATE, ST_CTX_INVALID), a new session (OP_INIT, then OP_FINAL, whose
digest is checked against hashlib) and a one-shot job of another mode (hashlib) all complete.
Each round first runs a one-shot job so that the part's state is restored from the slot, not
kept in the core. Prints its seed (HCE_SEED); cycle watchdog per step.
"""

import random

import cocotb
from cocotb.triggers import RisingEdge

from sess_abort_tests import SLOT, STEP_LIMIT, ST_ABORTED, Bench, Step, _msg
from sess_tests import OP_FINAL, OP_HASH, OP_INIT, OP_UPDATE, ST_CTX_INVALID, expected, started

from model import hce_hash_model as hm  # noqa: E402

SHA256, SHA512 = hm.MODE_SHA256, hm.MODE_SHA512


async def _round(bench, opcode, delay):
    """One round: a one-shot job, the failing part with its abort, the probes. Returns the
    part's status and its length in cycles (header handshake to status)."""
    eng = bench.eng
    what = f"opcode {opcode:#x} abort at {delay}"
    m = _msg(bench.rng, 70)
    await bench.run_steps([Step(OP_HASH, SHA512, m, out=expected(SHA512, m, 0))],
                          f"{what}: setup")
    idx = len(eng.jobs)
    eng.rng = random.Random(bench.round_seed)
    pulse = cocotb.start_soon(bench._pulse(idx & 0xFFFF, delay, None))
    eng.submit(opcode, SHA256, SLOT, _msg(bench.rng, 100))
    start = await pulse
    while len(eng.statuses) <= idx:
        await RisingEdge(bench.dut.clk_i)
        if eng.cycle - start > STEP_LIMIT:
            raise AssertionError(f"{what}: cycle watchdog, no status after {STEP_LIMIT} cycles")
    length = eng.cycle - start
    await eng.drain(STEP_LIMIT)
    status = eng.statuses[idx]["status"]
    if status not in (ST_CTX_INVALID, ST_ABORTED):
        bench.errors.append(f"{what}: the part ended with status {status:#x}")
    key = f"{status:#x}"
    bench.outcomes[key] = bench.outcomes.get(key, 0) + 1
    m1, m2, m3 = _msg(bench.rng, 90), _msg(bench.rng, 20), _msg(bench.rng, 70)
    probe = [Step(OP_UPDATE, SHA256, b"q", status=ST_CTX_INVALID),
             Step(OP_INIT, SHA256, m1),
             Step(OP_FINAL, SHA256, m2, out=expected(SHA256, m1 + m2, 0)),
             Step(OP_HASH, SHA512, m3, out=expected(SHA512, m3, 0))]
    try:
        await bench.run_steps(probe, f"{what}: probe")
    except AssertionError as exc:
        raise AssertionError(f"{what} (part ended {status:#x} after {length} cycles): probe: "
                             f"{exc}") from exc
    return status, length


async def _sweep(dut, opcode, salt):
    rng, eng = await started(dut, f"sess_abort_invalid {opcode:#x}", salt)
    bench = Bench(dut, rng, eng)
    status, length = await _round(bench, opcode, None)
    assert status == ST_CTX_INVALID, f"the part without an abort ended {status:#x}"
    for delay in range(1, length + 3):
        await _round(bench, opcode, delay)
        if len(bench.errors) > 10:
            break
    assert not bench.errors, "\n".join(bench.errors[:12])
    print(f"sess_abort_invalid {opcode:#x}: part of {length} cycles, outcomes "
          f"{bench.outcomes} in {eng.cycle} cycles")


@cocotb.test(timeout_time=2000, timeout_unit="ms")
async def sess_abort_invalid_update(dut):
    """CTRL.ABORT swept over an OP_UPDATE on an empty slot."""
    await _sweep(dut, OP_UPDATE, 80)


@cocotb.test(timeout_time=2000, timeout_unit="ms")
async def sess_abort_invalid_final(dut):
    """CTRL.ABORT swept over an OP_FINAL on an empty slot."""
    await _sweep(dut, OP_FINAL, 81)
