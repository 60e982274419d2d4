"""Unit test of the sequencer's node stack (hce_seq_stack) with its RAS ports.

Builds hce_seq_stack alone with the package, the common cells, the sequencer's package and the
bound checkers (dv/assert/assert.f and the sequencer's bind file), once, in
build/seq/seq_stack, and runs the cocotb module seq_stack_tb once per seed (dv/conftest.py).
Run: .venv/bin/python -m pytest -q dv/seq (one seed: HCE_SEED=2 ...)
"""

import hce_sim

HCE_TIER = 2  # dv/conftest.py: a short build, started after the engine's


def hce_build(item):
    """One build for every test of this module."""
    return ("seq_stack", ())


def test_seq_stack(seed):
    srcs = hce_sim.read_filelist("rtl/pkg/pkg.f", "rtl/common/common.f", "dv/assert/assert.f")
    srcs += [str(hce_sim.ROOT / p) for p in (
        "rtl/seq/hce_seq_pkg.sv", "rtl/seq/hce_seq_stack.sv", "dv/assert/hce_seq_chk.sv",
        "dv/assert/hce_seq_stack_chk.sv", "dv/assert/hce_seq_nfifo_chk.sv",
        "dv/assert/hce_seq_bind.sv")]
    hce_sim.run("seq/seq_stack", "hce_seq_stack", srcs, "seq_stack_tb", seed=seed)
