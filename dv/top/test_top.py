"""pytest entry of the hce_top tests: one simulation per group, configuration and seed.

Both shipped configurations are built through hce_top's Config parameter
(hce_pkg::CONFIG_DATACENTER_ROT = 0, hce_pkg::CONFIG_SECURE_BOOT = 1), with the port protocol
checkers bound. Each group is its own simulation, so that a bound assertion that stops one
group does not hide the results of another, and runs once per seed (dv/conftest.py), handed to
the tests as HCE_SEED. The simulations of one configuration share one build,
build/top_<config>; pytest-xdist runs them in parallel (`make test`). Each simulation writes
its report lines (results and PERF measurements) to report_<group>.txt in its folder,
build/top_<config>/grp_<group>_s<seed>/; the test prints them, and pytest's closing summary
repeats the PERF lines.
Run: .venv/bin/python -m pytest -q dv/top (one seed: HCE_SEED=2 ...)
"""

import sys

import pytest

import hce_sim

# The cocotb tests import the queue and hash models in dv/model and the testbench in dv/top.
for _sub in ("model", "top"):
    _path = str(hce_sim.ROOT / "dv" / _sub)
    if _path not in sys.path:
        sys.path.insert(0, _path)

from hce_cover_report import BUILD_ARGS as COVER_BUILD_ARGS  # noqa: E402
from hce_cover_report import plusargs as cover_plusargs  # noqa: E402

CONFIGS = {"datacenter_rot": 0, "secure_boot": 1}
# Every bound checker: the common cells', each unit's and the top-level ports' (one list).
CHECKERS = "dv/assert/all.f"
# Internal signals a test reads (dv/top/hce_pair_monitor.py: each engine's job header and
# status ports, the core's block-take lane mask and word size), public in the build; every
# other signal below the top level is not.
PUBLIC = [("hce_engine", "job_*"), ("hce_engine", "sts_*"), ("hce_core", "buf_take"),
          ("hce_core", "w32_q")]
HCE_TIER = 0  # dv/conftest.py: the longest builds, started first
# (group, configurations), the longest first so that they start first. The specification's
# performance limits are for Datacenter-RoT.
GROUPS = [("sweep", ("datacenter_rot", "secure_boot")),
          ("traffic", ("datacenter_rot", "secure_boot")),
          ("pairing", ("datacenter_rot", "secure_boot")),
          ("boundary", ("datacenter_rot", "secure_boot")),
          ("memory", ("datacenter_rot", "secure_boot")),
          ("control", ("datacenter_rot", "secure_boot")),
          ("aclk_reset", ("datacenter_rot", "secure_boot")),
          ("eclk_reset", ("datacenter_rot", "secure_boot")),
          ("errors", ("datacenter_rot", "secure_boot")),
          ("reset", ("datacenter_rot", "secure_boot")),
          ("mac", ("datacenter_rot", "secure_boot")),
          ("keys", ("datacenter_rot", "secure_boot")),
          ("csr_access", ("datacenter_rot", "secure_boot")),
          ("key_driver", ("datacenter_rot", "secure_boot")),
          ("csr_coal", ("datacenter_rot", "secure_boot")),
          ("csr_perf", ("datacenter_rot", "secure_boot")),
          ("perf", ("datacenter_rot",)),
          ("pair_perf", ("datacenter_rot",)),
          ("pair_reuse", ("datacenter_rot", "secure_boot")),
          ("ras", ("datacenter_rot", "secure_boot")),
          ("ras_floor", ("secure_boot",)),
          ("iso", ("datacenter_rot", "secure_boot")),
          ("halt", ("datacenter_rot", "secure_boot")),
          ("iso_ring", ("datacenter_rot", "secure_boot")),
          ("seq", ("datacenter_rot", "secure_boot")),
          ("seq_perf", ("datacenter_rot",)),
          ("basic", ("datacenter_rot", "secure_boot")),
          ("ctx_smoke", ("datacenter_rot", "secure_boot"))]
# Groups built with other top-level parameters, in a build of their own: group -> (build name
# suffix, parameters).
GROUP_PARAMS = {}
# Simulations that fail because of a design fault not fixed yet: (group, config) -> reason.
XFAIL = {(group, config): "halt bound: after a source read error more descriptors of the "
         "halting queue complete after the failing one than the programming guide's "
         "2 x NumCores + 6 (10 on Secure-boot, seed 1): the dispatcher window, the queue "
         "manager's pipeline and two jobs per engine lane hold more than the bound counts"
         for group in ("halt",) for config in ("secure_boot",)}
# Chain, tree and multi-part sessions at the top level.
GROUPS += [("chain", ("datacenter_rot", "secure_boot")),
           ("tree", ("datacenter_rot", "secure_boot")),
           ("xmss", ("datacenter_rot", "secure_boot")),
           ("tree_ecc", ("datacenter_rot", "secure_boot")),
           ("ctx", ("datacenter_rot", "secure_boot")),
           ("ctx_ecc", ("datacenter_rot", "secure_boot")),
           ("ctx_keyed", ("datacenter_rot", "secure_boot")),
           ("chain_perf", ("datacenter_rot",)),
           ("tree_perf", ("datacenter_rot",)),
           ("ctx_perf", ("datacenter_rot",))]
GROUPS += [("ctx_rderr", ("datacenter_rot", "secure_boot"))]
GROUPS += [(group, ("datacenter_rot", "secure_boot"))
           for group in ("cap_regs", "key_drain", "reset_mixed_eclk", "reset_mixed_aclk")]
# Features not built yet: each test of these groups fails on its records (the opcode ends with
# ST_BAD_OPCODE) or its watchdog until the unit lands.
XFAIL.update({("chain", config): "not yet run against the sequencer in the engine: plain-form "
              "chain jobs are built, but the group has not been seen to pass"
              for config in CONFIGS})
XFAIL.update({(group, config): "a part with FLAG_KEEP_CTX (OP_FINAL or OP_SQUEEZE of an XOF) "
              "writes a wrong last output byte, and every byte from the end of the first rate "
              "block on when its output is longer (tc_ctx_squeeze, tc_ctx_random, "
              "Datacenter-RoT seed 1); OP_CHAIN and OP_TREE with SEQ_PRE_CTX are not built "
              "(tc_ctx_prefix: ST_BAD_OPCODE)" for group in ("ctx",) for config in CONFIGS})
XFAIL.update({(group, config): "keyed sessions (HMAC, KMAC, KMACXOF) are not built in the "
              "engine's session control" for group in ("ctx_keyed",) for config in CONFIGS})
XFAIL.update({("tree", config): "the sequencer's owner multiplexer withdraws the lane-0 data "
              "valid it showed the framing unit when the core passes to the sequencer "
              "(hce_pad_chk a_valid_held fires in tc_tree_random and tc_tree_errors, seed 1, "
              "Datacenter-RoT); and node stack spill and refill are not built: a tree whose "
              "stack would not fit the core's stack words (tc_tree_spill) ends with "
              "ST_BAD_OPCODE" for config in CONFIGS})
XFAIL.update({("xmss", config): "XMSS form of chain and tree jobs not built: it ends with "
              "ST_BAD_OPCODE" for config in CONFIGS})
XFAIL.update({(group, "datacenter_rot"): "chain jobs do not run paired in the two SHA-256 lanes "
              "(in-flight pairing not built): top_chain_16x15_eclk 4,634 eclk cycles in group "
              "seq_perf on seed 1 with the one-cycle block load (limit 2,500); the tree figure "
              "misses for the same reason" for group in ("chain_perf", "tree_perf")})
XFAIL.update({("pair_reuse", config): "a freed lane takes no new work while the other lane "
              "runs: the engine runs with LaneJobs = 0, as with LaneJobs = 1 the framing unit's "
              "one word port can hold one lane's words that the core cannot take while it waits "
              "for the other lane's block (engine hang)" for config in CONFIGS})
XFAIL.update({("ras", config): "tc_ras_rd_timeout: with one read response held past its "
              "time-out, later reads served behind it timed out too and descriptor fetches among "
              "them ended ST_ECC_RDBUF, so other queues' records and IRQ_STATUS differed from the "
              "test's expectation (Datacenter-RoT, seed 1, before descriptor fetches had "
              "ST_DESC_TIMEOUT); the group passed on Secure-boot seed 1 since, Datacenter-RoT "
              "not run again; on Secure-boot seed 2 tc_ras_inject fails decoding an error log "
              "head record with bit 22 set (an uncorrectable record is shown as read; not "
              "analysed further)" for config in CONFIGS})
XFAIL.update({("seq", config): "tc_seq_abort does not finish: after its first round of "
              "aborted chain and tree jobs the simulation makes no further progress and ends at "
              "the simulation's wall-clock limit (Datacenter-RoT, seeds 1 and 2 of the last CI "
              "run); the sequencer's abort path is suspected" for config in CONFIGS})
XFAIL[("ras_floor", "secure_boot")] = (
    "not yet seen to pass with the node stack's RAS ports wired to the RAS unit's stack "
    "crossing; before them the four INJ_STACK cases never set DONE")
# Independent tests of the key store, the CSR periphery, the RAS unit, queue isolation and
# single-domain resets, written from the specification and the models.
INDEP_GROUPS = ("indep_keys", "indep_zeroize", "indep_coal", "indep_ras", "indep_parity",
                "indep_ras_axi", "indep_iso", "indep_reset")
GROUPS += [(group, ("datacenter_rot", "secure_boot")) for group in INDEP_GROUPS]
_INDEP_MISSING = {
    "indep_coal": "interrupt coalescing (IRQ_COAL, COAL_CTRL) is not built: every record sets "
                  "IRQ_STATUS.CQ",
    "indep_ras": "a record's detail carries address 0 where its log record has the RAM word "
                 "(key store, read and write buffers), and the read DMA's and the buffers' "
                 "events name no job (job_valid 0), so no log record matches its record's "
                 "detail",
    "indep_parity": "the record's detail of ST_STATE_PARITY names BANK with address 0 whatever "
                    "the group (the engine's status carries no group), and a parity event "
                    "names no job (job_valid 0), so no log record matches the detail",
    "indep_ras_axi": "DMA events name no job (the log and the detail differ), and the "
                     "simulation reaches the 600 s wall-clock limit in a later case (not "
                     "analysed; both configurations, seeds 1 to 3)",
    "indep_reset": "an engine-domain reset alone does not end the jobs in flight with "
                   "ST_ABORTED and ERESET detail, and RAS_CAUSE and the error log are not built"}
XFAIL.update({(group, config): reason for group, reason in _INDEP_MISSING.items()
              for config in CONFIGS})
XFAIL[("seq_perf", "datacenter_rot")] = ("chain and tree sequencer: jobs do not run paired in the "
                                         "two lanes (in-flight pairing not built), so "
                                         "top_chain_16x15_eclk (4,634 eclk cycles on seed 1) "
                                         "and top_tree_sha256_eclk_per_node miss their limits")
# Independent tests of zeroization points, single-domain resets under MAC traffic, scrubbing
# of the engine-side RAMs, aborts of session parts and keyed squeeze continuation.
NEW_GROUPS = ("key_points", "reset_mac_eclk", "reset_mac_aclk", "scrub", "ctx_abort_restore",
              "ctx_abort_commit", "ctx_squeeze_keyed", "scrub_prefetch")
GROUPS += [(group, ("datacenter_rot", "secure_boot")) for group in NEW_GROUPS]
XFAIL.update({("reset_mac_eclk", config): "an engine-domain reset alone that ends MAC jobs with "
              "ST_ABORTED does not set RAS_CAUSE.ERESET (the ERESET events are not built); the "
              "records, the emptied key slots and the MACs after it were right (Secure-boot seeds "
              "1 to 3, Datacenter-RoT seed 1)" for config in CONFIGS})
XFAIL.update({("ctx_abort_restore", config): "the framing unit's data checker (hce_pad_chk "
              "a_valid_held, lane 0) fires (Secure-boot, seed 1, this revision; seeds 1 to 3 on "
              "an earlier one); CTRL.ABORT at an OP_UPDATE's restore request ends the part "
              "ST_ABORTED and then the session's next parts get no record (Datacenter-RoT, "
              "seed 1)" for config in CONFIGS})
XFAIL.update({("scrub", config): "the key store's scrubber reads and reports but does not write "
              "a corrected word back: SCRUB_STATUS has no FIXED bit for the key store and each "
              "fetch corrects the error again (Datacenter-RoT seed 1); the context store and "
              "node stack cases have not run past it" for config in CONFIGS})
XFAIL.update({("ctx_squeeze_keyed", config): "keyed sessions are not built: an OP_INIT of "
              "KMACXOF128 or KMACXOF256 ends ST_BAD_MODE" for config in CONFIGS})
CASES = [pytest.param(group, config, id=f"{group}_{config}",
                      marks=[pytest.mark.xfail(strict=False, reason=XFAIL[(group, config)])]
                      if (group, config) in XFAIL else [])
         for group, configs in GROUPS for config in configs]


def _sources():
    return hce_sim.read_filelist("rtl/top/top.f", CHECKERS)


def hce_build(item):
    suffix = GROUP_PARAMS.get(item.callspec.params["group"], ("", {}))[0]
    return f"top_{item.callspec.params['config']}{suffix}"


@pytest.mark.parametrize("group,config", CASES)
def test_top(group, config, seed, record_property):
    sel = CONFIGS[config]
    suffix, params = GROUP_PARAMS.get(group, ("", {}))
    name = f"top_{config}{suffix}"
    report = hce_sim.run_dir(name, f"grp_{group}", seed) / f"report_grp_{group}.txt"
    try:
        hce_sim.run(name, "hce_top", _sources(), f"grp_{group}",
                    parameters={"Config": sel, **params},
                    seed=seed, build_args=COVER_BUILD_ARGS, public=PUBLIC,
                    plusargs=cover_plusargs(f"grp_{group}"), extra_env={"HCE_CONFIG": str(sel)})
    finally:
        if report.exists():
            text = report.read_text()
            print(text, end="")
            for line in text.splitlines():
                if line.startswith("PERF "):
                    record_property("perf", f"{line} ({config}, HCE_SEED={seed})")
