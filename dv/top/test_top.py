"""pytest entry of the hce_top tests: one pytest item per cocotb test case.

Both shipped configurations are built through hce_top's Config parameter
(hce_pkg::CONFIG_DATACENTER_ROT = 0, hce_pkg::CONFIG_SECURE_BOOT = 1), with the port protocol
checkers bound. Each group (a cocotb module dv/top/grp_<group>.py) is one simulation per
configuration and seed, so that a bound assertion that stops one group does not hide the
results of another; hce_sim runs the cases after a stopped one again in a new simulation.
The simulations of one configuration share one build, build/top_<config>.

Items: one per case of a simulation, the cases read from the group's `pyuvm.test()(Class)`
lines. The items of one simulation carry one `xdist_group` mark and go to one pytest-xdist
worker together (dv/conftest.py's scheduler): the first of them to run starts the simulation,
with every selected case of it, and each item then reports its own case's outcome.
dv/top/known_failures.py names the cases that are expected to fail (strict: one that passes
fails the run). A simulation's report lines (the per-case
summary and PERF measurements) are in report_grp_<group>.txt in its folder,
build/top_<config>/grp_<group>_s<seed>/; each item prints its case's lines, and pytest's
closing summary repeats every PERF line.

Suites: `make test` (HCE_SUITE unset or "test") runs every group once, on the configuration
and seed of choice() below; `make test-full` (HCE_SUITE=full) runs every group on each of its
configurations and every seed of hce_sim.CI_SEEDS. HCE_SEED replaces the seeds of
either suite.
Run: .venv/bin/python -m pytest -q -n 2 dv/top/test_top.py -k 'basic'
"""

import os
import re
import sys

import pytest

import hce_sim

# The cocotb tests import the queue and hash models in dv/model and the testbench in dv/top.
for _sub in ("model", "top"):
    _path = str(hce_sim.ROOT / "dv" / _sub)
    if _path not in sys.path:
        sys.path.insert(0, _path)

import known_failures  # noqa: E402
from hce_cover_report import BUILD_ARGS as COVER_BUILD_ARGS  # noqa: E402
from hce_cover_report import plusargs as cover_plusargs  # noqa: E402

CONFIGS = {"datacenter_rot": 0, "secure_boot": 1}
DC = "datacenter_rot"
SB = "secure_boot"
BOTH = (DC, SB)
# Every bound checker: the common cells', each unit's and the top-level ports' (one list).
CHECKERS = "dv/assert/all.f"
# Internal signals a test reads (dv/top/hce_pair_monitor.py: each engine's job header and
# status ports, the core's block-take lane mask and word size), public in the build; every
# other signal below the top level is not.
PUBLIC = [("hce_engine", "job_*"), ("hce_engine", "sts_*"), ("hce_core", "buf_take"),
          ("hce_core", "w32_q")]
HCE_TIER = 0  # dv/conftest.py: the longest builds, started first
# (group, configurations), one line per group, the longest simulations first so that they
# start first. The specification's performance limits are for Datacenter-RoT.
GROUPS = [
    ("sweep", BOTH),
    ("traffic", BOTH),
    ("pairing", BOTH),
    ("boundary", BOTH),
    ("memory", BOTH),
    ("control", BOTH),
    ("aclk_reset", BOTH),
    ("eclk_reset", BOTH),
    ("errors", BOTH),
    ("reset", BOTH),
    ("mac", BOTH),
    ("keys", BOTH),
    ("csr_access", BOTH),
    ("key_driver", BOTH),
    ("csr_coal", BOTH),
    ("csr_perf", BOTH),
    ("perf", (DC,)),
    ("pair_perf", (DC,)),
    ("pair_lane_fill", (DC,)),
    ("pair_reuse", BOTH),
    ("ras", BOTH),
    ("iso", BOTH),
    ("halt", BOTH),
    ("iso_ring", BOTH),
    ("seq", BOTH),
    ("seq_abort", BOTH),
    ("seq_perf", (DC,)),
    ("basic", BOTH),
    ("ctx_smoke", BOTH),
    ("chain", BOTH),
    ("tree", BOTH),
    ("tree_spill", BOTH),
    ("tree_abort", BOTH),
    ("tree_lms", BOTH),
    ("xmss", BOTH),
    ("tree_ecc", BOTH),
    ("ctx", BOTH),
    ("ctx_ecc", BOTH),
    ("ctx_keyed", BOTH),
    ("chain_perf", (DC,)),
    ("tree_perf", (DC,)),
    ("ctx_perf", (DC,)),
    ("ctx_rderr", BOTH),
    ("indep_keys", BOTH),
    ("indep_zeroize", BOTH),
    ("indep_coal", BOTH),
    ("indep_ras", BOTH),
    ("indep_parity", BOTH),
    ("indep_ras_axi", BOTH),
    ("indep_iso", BOTH),
    ("indep_reset", BOTH),
    ("key_points", BOTH),
    ("reset_mac_eclk", BOTH),
    ("reset_mac_aclk", BOTH),
    ("scrub", BOTH),
    ("ctx_abort_restore", BOTH),
    ("ctx_abort_commit", BOTH),
    ("ctx_squeeze_keyed", BOTH),
    ("scrub_prefetch", BOTH),
    ("sim_speed", BOTH),
    ("ctx_sqz_pos", BOTH),
    ("ctx_abort_phases", BOTH),
    ("key_zeroize_window", BOTH),
    ("csr_strobes", BOTH),
    ("wr_timeout", BOTH),
    ("chain_fields", BOTH),
    ("key_scrub", BOTH),
    ("aw_wait", BOTH),
    ("aw_wait_memory", BOTH),
    ("cpl_atomic", BOTH),
    ("lane_stall", (DC,)),
    ("queue_hold", (DC,)),
    ("queue_weight", BOTH),
    ("cap_regs", BOTH),
    ("key_drain", BOTH),
    ("reset_mixed_eclk", BOTH),
    ("reset_mixed_aclk", BOTH),
    ("rdma_status", BOTH),
    ("ras_arm_reset", BOTH),
    ("parity_detail", BOTH),
    ("key_ereset", BOTH),
    ("pair_rate_seeds", (DC,)),
    ("ctx_abort_keep", BOTH),
    ("ctx_abort_parts", BOTH),
    ("ctx_abort_noblock", BOTH),
    ("ctx_abort_noblock_init", BOTH),
    ("ctx_abort_noblock_squeeze", BOTH),
    ("ctx_qdisable_noblock", BOTH),
    ("ctx_abort_clear", BOTH),
    ("par_idle_half", BOTH),
    ("key_corr", BOTH),
    ("ctx_keyed_race", BOTH),
    ("rd_quar", BOTH),
    ("key_retire_reuse", (DC,)),
    ("key_ident_reuse", BOTH),
    ("key_mac_b2b", BOTH),
    ("key_slow_eclk", BOTH),
    ("ras_ovf", (DC,)),
    ("tree_spill_ereset", BOTH),
    ("ctx_interleave_cut", BOTH),
]
# Groups built with other top-level parameters, in a build of their own: group -> (build name
# suffix, parameters).
GROUP_PARAMS = {}
# `make test`'s run of a group where it is not the default (Secure-boot where the group runs
# there, else its only configuration; seed 1): group -> (configuration, seed, reason).
QUICK = {
}
# Cycle budget of one simulation, all of its cases together, per configuration, so that a
# simulation ends by a cycle watchdog, with the jobs outstanding reported, inside its
# wall-clock limit (hce_sim.SIM_TIMEOUT, 600 s). Rates measured per case, in aclk cycles per
# CPU second, with the machine loaded four to seven times over: Datacenter-RoT 393 to 534
# (median 447), Secure-boot 933 to 2,449 (median 1,607); the budgets take 400 s and 336 s at
# the medians, 458 s and 579 s at the lowest rates. The largest Secure-boot group needed about
# 470,000 cycles (grp_tree before its spill cases ran their trees, now grp_tree_spill);
# the measured Datacenter-RoT groups of `make test` need at most about 35,000, and the two tree
# performance cases have not been seen to finish within it. HCE_SIM_CYCLES overrides it.
SIM_CYCLES = {DC: 180_000, SB: 540_000}
# Groups whose simulation needs more: group -> {configuration: budget}. The 4,096-leaf SHA-256
# tree of the tree performance cases takes 204,750 aclk cycles at the limit of 40 eclk cycles
# per node (197,963 measured), so their budget is that and a margin for the set-up; at the
# median rate above it is 515 s, inside the wall-clock limit. HceSeqAbortTest (a group of its
# own) puts two long chain or tree jobs on every queue in each of its two rounds, so each core
# has the work of Secure-boot's one core (four long jobs a round) and the round ends with the
# slowest of the four: it took 219,988, 323,925 and 365,665 aclk cycles at seeds 1 to 3
# (Secure-boot: 172,819 at seed 1), so its budget is the largest and a fifth more; at the
# slowest rate measured for it, 1,428 aclk cycles per CPU second, that is 308 s of CPU time
# (its wall-clock time was 2.0 to 2.4 times its CPU time at a load average of 15 on 8 cores,
# where a run near the budget would reach the wall-clock limit first: README, known issues).
SIM_CYCLES_GROUP = {
    "seq_perf": {DC: 230_000},
    "tree_perf": {DC: 230_000},
    # HceTreeAbortTest runs its jobs again after the abort; at Datacenter-RoT its SHA-512 tree
    # of 1,023 nodes takes at most 240,405 aclk cycles at the specification's SHA-512 rate
    # (tc_tree_abort), and the abort phase about 56,000 (HceChainAbortTest, 55,743 measured):
    # about 300,000, and a fifth more.
    "tree_abort": {DC: 360_000},
    "seq_abort": {DC: 440_000},
    # grp_key_slow_eclk runs eclk 16 times slower than aclk (hce_tb_clock.GROUP_CLOCKS), so its
    # MAC jobs take 16 times as many aclk cycles: at the default clocks its case needs 16,048 to
    # 17,645 aclk cycles at Datacenter-RoT (seeds 1 to 3) and 12,523 to 14,105 at Secure-boot,
    # and 154,582 at Secure-boot at its own clocks (seed 1, larger runs of MAC jobs, the keys
    # checker's stops ignored), about ten times as many. The slow eclk makes a cycle cheap: 2,809
    # to 3,046 aclk cycles per CPU second at Datacenter-RoT, 8,213 to 9,361 at Secure-boot.
    # HceKeyAbortAcceptTest adds about 5,000 to 7,600 aclk cycles per abort delay (a KMAC job, an
    # aborted MAC job whose record's write response is held 1,200 cycles, a zeroization and a
    # load), 33 delays: seed 1, 249,925 at Datacenter-RoT (the group 343,291, 482 s of wall-clock
    # time at a load average near 30 on 8 cores) and 162,638 at Secure-boot (the group 285,396,
    # inside the default budget).
    "key_slow_eclk": {DC: 500_000},
    # grp_ras_ovf runs aclk 256 times slower than eclk (hce_tb_clock.GROUP_CLOCKS), so an aclk
    # cycle costs 256 eclk cycles: its case took 1,199 aclk cycles at Datacenter-RoT seeds 1 to 3
    # with its three rounds (84 to 92 s of CPU time, 13 to 14 aclk cycles per CPU second, 148 to
    # 231 s of wall-clock time on a loaded machine); the budget is its own max_cycles.
    "ras_ovf": {DC: 1_600},
    # HceTreeSpillEreset*Test: each round runs a SHAKE256 tree of 1,023 nodes to its spill (about
    # 50,000 aclk cycles) and, after the reset, one such tree per core (about 57,000 at
    # Datacenter-RoT); one round per case at Datacenter-RoT: about 215,000, and a fifth more.
    "tree_spill_ereset": {DC: 260_000},
    # grp_xmss: its cases' own budgets together, 800,000 (HceChainXmssTest) and 1,800,000
    # (HceTreeXmssTest); each case checks its jobs' specified work against its budget before it
    # submits (tc_chain_xmss). At the XMSS form's cost (three PRF calls and H per node, up to
    # nine SHA-512 blocks of 88 eclk cycles) a 300-leaf SHA-512 tree alone is 236,808 eclk,
    # 296,010 aclk cycles, and Secure-boot's one core runs 16 trees of 2 to 300 leaves: the
    # largest case bound seen (seeds 1 to 3) is 1,373,550 (Secure-boot's trees at seed 3,
    # 1,050,840 of specified work). Measured, chain and tree case together (seeds 1 to 3):
    # Datacenter-RoT 483,822 to 730,949 aclk cycles at 1,174 to 2,083 aclk cycles per CPU
    # second, Secure-boot 921,878 and more at about 4,800: more than the wall-clock limit holds
    # on a loaded machine (README, known issues).
    "xmss": {DC: 2_600_000, SB: 2_600_000},
}

SUITE = os.environ.get("HCE_SUITE", "test").strip() or "test"
if SUITE not in ("test", "full"):
    raise ValueError(f"HCE_SUITE is 'test' or 'full', not {SUITE!r}")

CASE_RE = re.compile(r"^pyuvm\.test\(\)\((\w+)\)\s*$", re.M)


def group_cases(group):
    """The cocotb test classes of dv/top/grp_<group>.py, in the order they run."""
    path = hce_sim.ROOT / "dv" / "top" / f"grp_{group}.py"
    cases = CASE_RE.findall(path.read_text())
    if not cases:
        raise ValueError(f"{path}: no `pyuvm.test()(Class)` line")
    return cases


def choice(group, configs):
    """`make test`'s (configuration, seed) of a group."""
    if group in QUICK:
        config, seed, _ = QUICK[group]
        if config not in configs:
            raise ValueError(f"QUICK[{group!r}]: the group does not run on {config}")
        return config, seed
    return (SB if SB in configs else configs[0]), 1


def runs(group, configs):
    """[(configuration, seed)] of a group in this suite; HCE_SEED replaces the seeds."""
    env_seeds = os.environ.get("HCE_SEED", "").strip()
    if SUITE == "full":
        return [(config, seed) for seed in hce_sim.suite_seeds() for config in configs]
    config, seed = choice(group, configs)
    return [(config, s) for s in (hce_sim.suite_seeds() if env_seeds else [seed])]


def _params():
    params = []
    for group, configs in GROUPS:
        cases = group_cases(group)
        for config, seed in runs(group, configs):
            sim = f"{group}-{config}-s{seed}"
            for case in cases:
                marks = [pytest.mark.xdist_group(sim)]
                tag = known_failures.lookup(group, case, config, seed)
                if tag is not None:
                    marks.append(pytest.mark.xfail(
                        strict=True, raises=HceCaseFailure,
                        reason=f"README known issue `{tag}`: {group} {case} on {config}, "
                               f"HCE_SEED={seed}, is expected to fail; if it passed, remove "
                               f"its entry from dv/top/known_failures.py"))
                params.append(pytest.param(group, config, seed, case, marks=marks,
                                           id=f"{sim}-{case}"))
    return params


class HceCaseFailure(AssertionError):
    """A case ran and failed its checks (a known failure is one of these)."""


class HceRunError(RuntimeError):
    """A case could not be judged: the build failed, or the simulation did not report it
    (killed at the wall-clock limit, crashed). Never an expected failure."""


def _sources():
    return hce_sim.read_filelist("rtl/top/top.f", CHECKERS)


def hce_build(item):
    callspec = getattr(item, "callspec", None)
    if callspec is None or "group" not in callspec.params:
        return None
    suffix = GROUP_PARAMS.get(item.callspec.params["group"], ("", {}))[0]
    return f"top_{item.callspec.params['config']}{suffix}"


# Simulations run in this process: (group, config, seed) -> (folder, outcome, lines by case).
_SIMS = {}


def _report_lines(path):
    """{case: [line]} of a report file; lines of no case go under None."""
    lines = {}
    if path.exists():
        for line in path.read_text(errors="replace").splitlines():
            case, sep, text = line.partition("\t")
            if not sep:
                case, text = None, line
            lines.setdefault(case, []).append(text)
    return lines


def _simulation(group, config, seed, session):
    key = (group, config, seed)
    if key in _SIMS:
        return _SIMS[key]
    # Every selected case of this simulation, in the group's order.
    cases = [item.callspec.params["case"] for item in session.items
             if getattr(item, "callspec", None) is not None
             and item.callspec.params.get("group") == group
             and item.callspec.params.get("config") == config
             and item.callspec.params.get("run_seed") == seed]
    suffix, params = GROUP_PARAMS.get(group, ("", {}))
    name = f"top_{config}{suffix}"
    module = f"grp_{group}"
    folder = hce_sim.run_dir(name, module, seed)
    try:
        folder, outcome = hce_sim.run_cases(
            name, "hce_top", _sources(), module, parameters={"Config": CONFIGS[config], **params},
            seed=seed, build_args=COVER_BUILD_ARGS, public=PUBLIC, testcase=cases,
            plusargs=cover_plusargs(module),
            extra_env={"HCE_CONFIG": str(CONFIGS[config]),
                       "HCE_SIM_CYCLES": os.environ.get("HCE_SIM_CYCLES",
                                                        str(SIM_CYCLES_GROUP.get(group, {}).get(
                                                            config, SIM_CYCLES[config])))})
        error = None
    except AssertionError as exc:
        outcome, error = {}, str(exc)
    _SIMS[key] = (folder, outcome, _report_lines(folder / f"report_{module}.txt"), error)
    return _SIMS[key]


@pytest.mark.parametrize("group,config,run_seed,case", _params())
def test_top(group, config, run_seed, case, request, record_property):
    seed = run_seed
    folder, outcome, lines, error = _simulation(group, config, seed, request.session)
    where = f"{group} {case} on {config}, HCE_SEED={seed}"
    for line in lines.get(case, []):
        print(line)
        if line.startswith("PERF "):
            record_property("perf", f"{line} ({group} {case}, {config}, HCE_SEED={seed})")
    if error is not None:
        raise HceRunError(f"{where}: not run: {error}")
    if case not in outcome:
        raise HceRunError(f"{where}: the simulation did not report this case (logs in {folder})")
    fail = outcome[case]
    if fail is None:
        return
    if fail.startswith(("not reported:", "did not run")):
        raise HceRunError(f"{where}: {fail}")
    raise HceCaseFailure(f"{where}: expected to pass, failed (logs in {folder}):\n{fail}")


def test_known_failure_table():
    """dv/top/known_failures.py against GROUPS, the grp_<group>.py cases and README.md's
    known issues (the check is described there)."""
    cases = {group: (configs, group_cases(group)) for group, configs in GROUPS}
    readme = (hce_sim.ROOT / "README.md").read_text()
    found = known_failures.problems(readme, cases, CONFIGS)
    assert not found, "expected-failure table:\n  " + "\n  ".join(found)
