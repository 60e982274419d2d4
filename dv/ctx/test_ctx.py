"""pytest entry of the context store unit tests: one simulation per configuration and seed.

test_ctx runs dv/ctx/ctx_store_tests.py on hce_ctx_tb (hce_ctx with stand-in core state
files and key load counts) at both shipped sizes, Datacenter-RoT (4 engines, 64 slots) and
Secure-boot (1 engine, 4 slots), with the context store checker (dv/assert/hce_ctx_bind.sv)
and the common-cell checkers bound. test_disp_slots runs dv/ctx/slots_tests.py on the
dispatcher's slot table, hce_disp_slots, at both sizes.
Run: .venv/bin/python -m pytest -q dv/ctx (one seed: HCE_SEED=2)"""

import pytest

import hce_sim

HCE_TIER = 2  # dv/conftest.py: a short build, with the common cells'
# The RAM write strobe and address that the double-error test aims its injection at.
PUBLIC = [("hce_ctx", "ram_wr_en"), ("hce_ctx", "ram_addr_mux")]
CONFIGS = [(4, 64), (1, 4)]


def _sources():
    srcs = hce_sim.read_filelist("rtl/core/engine.f", "rtl/ctx/ctx.f", "dv/assert/assert.f")
    srcs += [str(hce_sim.ROOT / "dv" / "assert" / n) for n in ("hce_ctx_chk.sv",
                                                              "hce_ctx_eng_chk.sv",
                                                              "hce_ctx_bind.sv")]
    srcs.append(str(hce_sim.ROOT / "dv" / "ctx" / "hce_ctx_tb.sv"))
    return srcs


def hce_build(item):
    params = dict(item.callspec.params) if hasattr(item, "callspec") else {}
    params.pop("seed", None)
    return (item.originalname, tuple(sorted(params.items())))


@pytest.mark.parametrize("num_eng,num_ctx", CONFIGS, ids=["dc_rot", "secure_boot"])
def test_ctx(num_eng, num_ctx, seed):
    params = {"NumEng": num_eng, "NumCtx": num_ctx}
    hce_sim.run(f"ctx/e{num_eng}_s{num_ctx}", "hce_ctx_tb", _sources(), "ctx_store_tests",
                parameters=params, seed=seed, public=PUBLIC,
                extra_env={f"HCE_P_{k}": str(v) for k, v in params.items()}
                | {"COCOTB_LOG_LEVEL": "WARNING"})


SLOT_CONFIGS = [(4, 8, 64), (1, 2, 4)]


@pytest.mark.parametrize("num_cores,num_queues,num_ctx", SLOT_CONFIGS,
                         ids=["dc_rot", "secure_boot"])
def test_disp_slots(num_cores, num_queues, num_ctx, seed):
    """The dispatcher's slot table (hce_disp_slots) against the reference model's."""
    params = {"NumCores": num_cores, "NumQueues": num_queues, "NumCtx": num_ctx, "MaxJobs": 2}
    srcs = hce_sim.read_filelist("rtl/pkg/pkg.f") + [
        str(hce_sim.ROOT / "rtl" / "disp" / n) for n in ("hce_disp_pkg.sv",
                                                         "hce_disp_slots.sv")] + [
        str(hce_sim.ROOT / "dv" / "assert" / n) for n in ("hce_disp_slots_chk.sv",
                                                          "hce_disp_slots_bind.sv")]
    hce_sim.run(f"ctx/slots_c{num_cores}", "hce_disp_slots", srcs, "slots_tests",
                parameters=params, seed=seed,
                extra_env={f"HCE_P_{k}": str(v) for k, v in params.items()}
                | {"COCOTB_LOG_LEVEL": "WARNING"})


def _sess_sources():
    srcs = hce_sim.read_filelist("rtl/core/engine.f", "rtl/ctx/ctx.f", "dv/assert/assert.f")
    for name in ("hce_engine_port_chk.sv", "hce_sqz_pack_chk.sv", "hce_engine_bind.sv",
                 "hce_core_chk.sv", "hce_core_bind.sv", "hce_pad_chk.sv", "hce_pad_seq_chk.sv",
                 "hce_pad_wcnt_chk.sv", "hce_pad_bind.sv", "hce_ctx_chk.sv", "hce_ctx_eng_chk.sv",
                 "hce_ctx_bind.sv"):
        srcs.append(str(hce_sim.ROOT / "dv" / "assert" / name))
    srcs.append(str(hce_sim.ROOT / "dv" / "ctx" / "hce_sess_tb.sv"))
    return srcs


@pytest.mark.parametrize("num_ctx", [4, 64], ids=["secure_boot", "dc_rot"])
def test_sess(num_ctx, seed):
    """Multi-part sessions on one engine with its context store (dv/ctx/sess_tests.py)."""
    params = {"NumCtx": num_ctx}
    hce_sim.run(f"ctx/sess_s{num_ctx}", "hce_sess_tb", _sess_sources(), "sess_tests",
                parameters=params, seed=seed,
                extra_env={"HCE_P_NumCtx": str(num_ctx), "COCOTB_LOG_LEVEL": "WARNING"})


def test_sess_sqz_pos(seed):
    """Squeeze continuation from every saved position of a rate block, SHAKE128 and SHAKE256
    (dv/ctx/sess_sqz_pos_tests.py), on the session bench with 4 slots."""
    params = {"NumCtx": 4}
    hce_sim.run("ctx/sess_s4", "hce_sess_tb", _sess_sources(), "sess_sqz_pos_tests",
                parameters=params, seed=seed,
                extra_env={"HCE_P_NumCtx": "4", "COCOTB_LOG_LEVEL": "WARNING"})


@pytest.mark.parametrize("module", ["sess_abort_tests", "sess_qabort_tests",
                                    "sess_abort_invalid_tests"],
                         ids=["abort", "qabort", "abort_invalid"])
def test_sess_abort(module, seed):
    """CTRL.ABORT (sess_abort_tests) and queue aborts (sess_qabort_tests) swept cycle by cycle
    over every kind of session part, and CTRL.ABORT over a part whose restore fails
    (sess_abort_invalid_tests), on the session bench with 4 slots."""
    params = {"NumCtx": 4}
    hce_sim.run("ctx/sess_s4", "hce_sess_tb", _sess_sources(), module,
                parameters=params, seed=seed,
                extra_env={"HCE_P_NumCtx": "4", "COCOTB_LOG_LEVEL": "WARNING"})
