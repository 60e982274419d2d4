"""Expected failures of the top-level test cases: one entry per cocotb test case.

Key: (group, cocotb test class, configuration or None for both, seed or None for every seed).
Value: the tag of the README's known-issues line that explains the failure (the line starts
with the tag in backquotes). dv/top/test_top.py marks every case named here as a strict
expected failure, so that a case that passes fails the run until its entry is removed: the
list stays exact. A case that is not named here must pass. An entry with a configuration or a
seed names the runs where the failure was seen; one with None holds for every run of the
case. `make test` runs one configuration and seed per group, `make test-full` the whole cross:
an entry for a run that `make test` does not make applies to `make test-full` only.

test_top.py::test_known_failure_table checks the table against the groups and the README:
every entry names a group of GROUPS and a case of its grp_<group>.py, every tag is a
known-issues line, and every tagged line is named here or in NOT_TEST_FAILURES.
"""

import re

DC = "datacenter_rot"
SB = "secure_boot"

# Seen at seed 1 on the configuration named, or on both where None (the README line names
# both, or the failure does not depend on the configuration); "not run" marks an entry kept
# from an earlier run's report that this table's last run did not make.
KNOWN_FAILURES = {
    # Chain and tree sequencer
    ("tree_spill", "HceTreeSpillTest", None, None): "tree-spill",
    # Context store and sessions
    # Key store and CSR periphery
    # RAS unit
    ("indep_ras", "HceIndepRasInjectTest", None, None): "ras-detail-log",
    # Engine and dispatcher
    # Resets and errors
}

# Tagged known-issues lines that describe no failing test case (a limit without a test, a
# feature or figure that no case checks): tag -> why no case names it.
NOT_TEST_FAILURES = {
    "netlist-x-start": "the synthesized netlist's behaviour from the all-X start in Icarus, found "
                       "with make netlist-sim (not a pytest case), whose job test starts from "
                       "random flop values instead",
}


def lookup(group, case, config, seed):
    """The tag of the most specific entry for one run of a case, or None."""
    for key in ((group, case, config, seed), (group, case, config, None),
                (group, case, None, seed), (group, case, None, None)):
        if key in KNOWN_FAILURES:
            return KNOWN_FAILURES[key]
    return None


# A known-issues line: "- `tag`: text".
TAG_RE = re.compile(r"^- `([a-z0-9][a-z0-9-]*)`:\s*(.*)$")


def readme_tags(readme_text):
    """{tag: the line's first text} of the tagged lines of the README's known issues."""
    lines = readme_text.splitlines()
    try:
        start = lines.index("## Known issues")
    except ValueError as exc:
        raise ValueError("README.md has no '## Known issues' section") from exc
    tags = {}
    for line in lines[start + 1:]:
        if line.startswith("## "):
            break
        match = TAG_RE.match(line)
        if match:
            if match.group(1) in tags:
                raise ValueError(f"README.md known issues: tag `{match.group(1)}` twice")
            tags[match.group(1)] = match.group(2)
    return tags


def problems(readme_text, group_cases, configs):
    """Every disagreement between the table, the groups and the README, as text lines.

    group_cases: {group: (configurations it runs on, [case classes])}."""
    out = []
    try:
        tags = readme_tags(readme_text)
    except ValueError as exc:
        return [str(exc)]
    for (group, case, config, seed), tag in KNOWN_FAILURES.items():
        where = f"entry ({group}, {case}, {config}, {seed})"
        if group not in group_cases:
            out.append(f"{where}: no group {group} in test_top.GROUPS")
            continue
        group_configs, cases = group_cases[group]
        if case not in cases:
            out.append(f"{where}: grp_{group}.py has no pyuvm.test()({case}) line")
        if config is not None and config not in configs:
            out.append(f"{where}: no configuration {config}")
        elif config is not None and config not in group_configs:
            out.append(f"{where}: group {group} does not run on {config}")
        if seed is not None and not isinstance(seed, int):
            out.append(f"{where}: the seed is an integer or None")
        if tag not in tags:
            out.append(f"{where}: tag `{tag}` is not a tagged line of README.md's known issues")
    used = set(KNOWN_FAILURES.values())
    for tag in NOT_TEST_FAILURES:
        if tag not in tags:
            out.append(f"NOT_TEST_FAILURES: tag `{tag}` is not a tagged line of README.md's "
                       "known issues")
        if tag in used:
            out.append(f"NOT_TEST_FAILURES: tag `{tag}` is also named by a failing case")
    for tag in tags:
        if tag not in used and tag not in NOT_TEST_FAILURES:
            out.append(f"README.md known issue `{tag}` is named by no entry of KNOWN_FAILURES "
                       "and not listed in NOT_TEST_FAILURES")
    return out
