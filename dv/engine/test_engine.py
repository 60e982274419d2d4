"""pytest entry of the engine testbench: one Verilator simulation per group and seed.

Every function runs one cocotb module of dv/engine on hce_engine (rtl/core/engine.f) with the
engine port checker (dv/assert/hce_engine_bind.sv), the engine's internal checker
(dv/assert/hce_engine_int_bind.sv: core zeroization, chain and tree parity reports), the core
port checker (dv/assert/hce_core_bind.sv) and the framing unit's port checker
(dv/assert/hce_pad_bind.sv) bound, so that a failing assertion or test in one group does not
mask the others. All groups share one build in build/engine/. Each group runs once per seed
(dv/conftest.py): the group's number below seeds Verilator's random initial state, and its
test class's SEED the stimulus, both offset by 1000 per seed after the first (seed 1 is the
original stimulus). The performance groups' PERF lines are repeated in pytest's closing
summary (also under pytest -q); each is also left in
build/engine/<group>_s<seed>/perf_<metric>.txt.
Run: .venv/bin/python -m pytest -q dv/engine (one seed: HCE_SEED=2 ...)
"""

from pathlib import Path

import pytest

import hce_sim

ROOT = Path(__file__).resolve().parents[2]
BUILD_NAME = "engine"
CORE_INDEX = 2  # as eng_env.CORE_INDEX
HCE_TIER = 1  # dv/conftest.py: built after the top level, before the common cells
# Signals below the top level that a test reads: the framing unit's core port and its lanes'
# word buffers (test_eng_abort_stalled).
PUBLIC = [("hce_pad", "pad_core_*"), ("hce_pad", "core_pad_word_rdy_i"),
          ("hce_pad", "ob_head_valid")]


def _sources():
    engine_f = "rtl/core/engine.f"
    srcs = [str(ROOT / "rtl" / "pkg" / "hce_pkg.sv")]
    # The common-cell checkers (dv/assert/assert.f) are bound too, on every FIFO, arbiter and
    # register slice inside the engine.
    for path in hce_sim.read_filelist(engine_f, "dv/assert/assert.f") + [
            str(ROOT / "dv" / "assert" / "hce_engine_port_chk.sv"),
            str(ROOT / "dv" / "assert" / "hce_sqz_pack_chk.sv"),
            str(ROOT / "dv" / "assert" / "hce_engine_bind.sv"),
            str(ROOT / "dv" / "assert" / "hce_engine_int_chk.sv"),
            str(ROOT / "dv" / "assert" / "hce_engine_int_bind.sv"),
            str(ROOT / "dv" / "assert" / "hce_core_chk.sv"),
            str(ROOT / "dv" / "assert" / "hce_core_bind.sv"),
            str(ROOT / "dv" / "assert" / "hce_pad_chk.sv"),
            str(ROOT / "dv" / "assert" / "hce_pad_seq_chk.sv"),
            str(ROOT / "dv" / "assert" / "hce_pad_wcnt_chk.sv"),
            str(ROOT / "dv" / "assert" / "hce_pad_bind.sv")]:
        if path not in srcs:
            srcs.append(path)
    return srcs


# The upset test's build: the engine bench with the state bank's lane registers writable
# (dv/engine/bank_upset.vlt), apart from the main build so that the other groups keep their
# speed.
UPSET_BUILD_NAME = "engine_upset"
UPSET_VLT = ROOT / "dv" / "engine" / "bank_upset.vlt"
UPSET_GROUP_SEED = 59


def hce_build(item):
    return UPSET_BUILD_NAME if item.originalname == "test_engine_upset" else BUILD_NAME


def _run(module, group_seed, seed):
    return hce_sim.run(BUILD_NAME, "hce_engine", _sources(), module,
                       parameters={"CoreIndex": CORE_INDEX}, seed=seed,
                       sim_seed=group_seed + 1000 * (seed - 1), public=PUBLIC,
                       extra_env={"COCOTB_LOG_LEVEL": "WARNING"})


GROUPS = [
    ("test_eng_fixed_modes", 11),
    ("test_eng_sha2_boundaries", 12),
    ("test_eng_keccak_boundaries", 13),
    ("test_eng_xof", 14),
    ("test_eng_kmac", 15),
    ("test_eng_hmac", 16),
    ("test_eng_random", 17),
    ("test_eng_dual", 18),
    ("test_eng_poison", 19),
    ("test_eng_key_errors", 20),
    ("test_eng_abort", 21),
    ("test_eng_reset", 22),
    ("test_eng_bad_job", 23),
    ("test_eng_long", 24),
    ("test_eng_abort_output", 25),
    ("test_eng_backpressure", 26),
    ("test_eng_parity", 27),
    ("test_eng_kmac_implied", 28),
    ("test_eng_abort_stalled", 29),
    ("test_eng_b2b_random", 51),
    ("test_eng_b2b_pairs", 52),
    ("test_eng_lane_abort", 53),
    ("test_eng_lane_poison", 54),
    ("test_eng_nop_failed", 55),
    ("test_eng_lane_abort_whole", 56),
    ("test_eng_lane_abort_output", 57),
    ("test_eng_reg_parity", 58),
    ("test_eng_lane_reuse", 60),
    ("test_eng_add_par_inject", 73),
]

PERF_GROUPS = [
    ("test_eng_perf_sha512", 31, "sha512_cycles_per_block"),
    ("test_eng_perf_sha256x2", 32, "sha256x2_cycles_per_block_pair"),
    ("test_eng_perf_shake256", 33, "shake256_cycles_per_block"),
    ("test_eng_perf_b2b_sha256", 41, "eng_b2b_sha256_cycles_per_job"),
    ("test_eng_perf_b2b_sha256x2", 42, "eng_b2b_sha256x2_cycles_per_pair"),
    ("test_eng_perf_b2b_sha512", 43, "eng_b2b_sha512_cycles_per_job"),
    ("test_eng_perf_b2b_sha3_256", 44, "eng_b2b_sha3_256_cycles_per_job"),
]


@pytest.mark.parametrize("module,group_seed", GROUPS,
                         ids=[getattr(g, "values", g)[0] for g in GROUPS])
def test_engine(module, group_seed, seed):
    _run(module, group_seed, seed)


@pytest.mark.parametrize("module,group_seed,metric", PERF_GROUPS,
                         ids=[getattr(g, "values", g)[0] for g in PERF_GROUPS])
def test_engine_perf(module, group_seed, metric, seed, record_property):
    perf_file = hce_sim.run_dir(BUILD_NAME, module, seed) / f"perf_{metric}.txt"
    try:
        _run(module, group_seed, seed)
    finally:
        if perf_file.exists():
            # Repeated in pytest's closing summary (dv/conftest.py), also under pytest -q.
            record_property("perf", f"{perf_file.read_text().strip()} (HCE_SEED={seed})")
    assert perf_file.exists(), f"{module} printed no PERF line"


def test_engine_upset(seed):
    """A data bit flipped in a state bank lane register (test_eng_bank_upset)."""
    hce_sim.run(UPSET_BUILD_NAME, "hce_engine", _sources() + [str(UPSET_VLT)],
                "test_eng_bank_upset", parameters={"CoreIndex": CORE_INDEX}, seed=seed,
                sim_seed=UPSET_GROUP_SEED + 1000 * (seed - 1), public=PUBLIC,
                extra_env={"COCOTB_LOG_LEVEL": "WARNING"})
