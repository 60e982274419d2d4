"""Report of `make coverage`: the RTL's line and branch coverage and the test plan's cover points.

Run after the test suite under the coverage build (HCE_COVERAGE=1, dv/hce_sim.py). It merges
every simulation's count file under the build folder with verilator_coverage, keeps its line
points and its branch points apart (--filter-type; together with the cover points, these would
count as one), and takes verilator_coverage's own figures of each (--report summary,hier): the
total, and per design unit (a module, or a parameter set of it), summed here per unit folder
(rtl/<unit>, the folder of the module's file). A line point is a statement block or a case
item, a branch point an if or else arm or a ?: arm; counts are per module, summed over its
instances. verilator_coverage --annotate writes the sources of every file with a point not
hit, each uncovered line marked with '%'. Exclusions are dv/coverage/exclusions.vlt, applied
in the build (an exclusion without its reason fails here). Cover points: every checker and
label of the test plan's "Cover points" table, hit when some entry of that checker hit it in
the checkers' cover report (dv/top/hce_cover_report.py, written by the same session).
Fails when total line or branch coverage is under LIMIT, a listed cover point is not hit, or
any step cannot run (no count file, a missing tool, an unparsed figure, a design unit with no
RTL file, unit sums that differ from the total).
Run: .venv/bin/python dv/coverage/hce_coverage.py [build folder, default build/coverage]
"""

import re
import shutil
import subprocess
import sys
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
LIMIT = 90.0
EXCLUSIONS = ROOT / "dv" / "coverage" / "exclusions.vlt"
TESTPLAN = ROOT / "doc" / "testplan.rst"
KINDS = ("line", "branch")
# verilator_coverage --report: "  <kind> : 82.4% (2436/2958)" under "Coverage Summary:", and
# "  <design unit>" then "    <kind> : ..." under "Design Unit Coverage Summary:".
FIGURE_RE = re.compile(r"^\s+(\w+)\s*: +[\d.]+% \(\s*(\d+)/\s*(\d+)\)$")
COVER_RE = re.compile(r"^(HIT|NOT HIT)\s+\d+\s+(\S.*)\s+\((c_\w+), (\w+)\.sv:\d+\)$")


def run(cmd):
    """Run a tool from the repository root (the count files name sources relative to it)."""
    done = subprocess.run(cmd, cwd=ROOT, capture_output=True, text=True)
    if done.returncode != 0:
        raise RuntimeError(f"{' '.join(cmd[:3])} ... failed:\n{done.stdout}{done.stderr}")
    return done.stdout


def figures(dat, kind, modules):
    """(total, {unit: [hit, points]}) of one kind's count file, from verilator_coverage."""
    text = run(["verilator_coverage", "--report", "summary,hier", "--levels", "0", str(dat)])
    total, units, unit, part = None, {}, None, None
    for line in text.splitlines():
        if line.endswith("Summary:"):
            part = line
            continue
        match = FIGURE_RE.match(line)
        if part == "Coverage Summary:" and match and match.group(1) == kind:
            total = [int(match.group(2)), int(match.group(3))]
        elif part == "Design Unit Coverage Summary:" and not line.startswith("    "):
            module = line.strip().split("__")[0]
            if module not in modules:
                raise RuntimeError(f"design unit {line.strip()}: no rtl/*/{module}.sv")
            unit = units.setdefault(modules[module], [0, 0])
        elif part == "Design Unit Coverage Summary:" and match and match.group(1) == kind:
            unit[0] += int(match.group(2))
            unit[1] += int(match.group(3))
    if total is None:
        raise RuntimeError(f"verilator_coverage --report {dat}: no {kind} figure")
    if [sum(u[0] for u in units.values()), sum(u[1] for u in units.values())] != total:
        raise RuntimeError(f"{dat}: the design units' {kind} points do not add up to the total")
    return total, units


def rate(hit, total):
    return 100.0 * hit / total if total else 100.0


def exclusions():
    """[(text, reason)] of the coverage_off lines. Raises on one without a reason, and on a
    region (-lines) whose reason does not start with a quoted piece of its first source line
    that is still there, so that an edit that moves the lines does not move the exclusion."""
    out = []
    for num, line in enumerate(EXCLUSIONS.read_text().splitlines(), 1):
        if line.startswith("coverage_off"):
            text, _, reason = line.partition("//")
            where = f"{EXCLUSIONS.name}:{num}"
            if not reason.strip():
                raise RuntimeError(f"{where}: exclusion without a reason")
            region = re.search(r'-file "([^"]+)" -lines (\d+)', text)
            if region:
                quote = re.match(r'\s*"([^"]+)"', reason)
                source = (ROOT / region.group(1)).read_text().splitlines()
                first = int(region.group(2))
                if not quote or first > len(source) or quote.group(1) not in source[first - 1]:
                    raise RuntimeError(f"{where}: {region.group(1)} line {first} does not hold "
                                       "the quoted text its reason starts with")
            out.append((text.strip(), reason.strip()))
    return out


def plan_points():
    """[(checker, label)] of the test plan's "Cover points" table."""
    text = TESTPLAN.read_text()
    start = text.index("\nCover points\n------------\n")
    rows = text[start:].split("\n\n")[2].splitlines()
    column = rows[0].index(" =") + 1
    points, checker = [], None
    for row in rows[1:]:
        if row.startswith("="):
            continue
        found = re.findall(r"``(hce_\w+_chk)``", row[:column])
        checker = found[0] if found else checker
        points += [(checker, label) for label in re.findall(r"``(c_\w+)``", row[column:])]
    if not points:
        raise RuntimeError(f"{TESTPLAN.name}: no cover point in its Cover points table")
    return points


def cover_points(build):
    """Lines on the test plan's cover points, and the ones not hit."""
    report = build / "cover_report.txt"
    if not report.exists():
        return [], [f"no cover report {report} (no top-level simulation ran)"]
    seen = {}
    for line in report.read_text().splitlines()[3:]:
        match = COVER_RE.match(line)
        if not match:
            raise RuntimeError(f"{report}: unparsed line: {line}")
        state, _, label, checker = match.groups()
        hits = seen.setdefault((checker, label), [0, 0])
        hits[0] += state == "HIT"
        hits[1] += 1
    lines, missing = [], []
    for point in plan_points():
        hit, total = seen.get(point, (0, 0))
        lines.append(f"  {'hit    ' if hit else 'NOT HIT'} {point[0]}.{point[1]}: "
                     f"{hit} of {total}")
        if not hit:
            missing.append(f"cover point not hit: {point[0]}.{point[1]}"
                           + ("" if total else " (not in the cover report)"))
    return lines, missing


def main(build):
    if shutil.which("verilator_coverage") is None:
        raise RuntimeError("verilator_coverage is not on PATH")
    excluded = exclusions()
    out = build / "report"
    # Count files are in the simulations' run folders (<module>_s<seed>), not in the builds.
    counts = sorted(p for p in build.glob("**/*.dat")
                    if re.search(r"_s\d+$", p.parent.name) and out not in p.parents)
    if not counts:
        raise RuntimeError(f"no count file under {build}: run the tests with HCE_COVERAGE=1")
    shutil.rmtree(out, ignore_errors=True)
    out.mkdir(parents=True)
    merged = out / "merged.dat"
    run(["verilator_coverage", "--write", str(merged)] + [str(p) for p in counts])
    modules = {path.stem: path.parent.name for path in (ROOT / "rtl").glob("*/*.sv")}
    got = {}
    for kind in KINDS:
        run(["verilator_coverage", "--filter-type", kind, "--write", str(out / f"{kind}.dat"),
             str(merged)])
        got[kind] = figures(out / f"{kind}.dat", kind, modules)
    run(["verilator_coverage", "--annotate", str(out / "annotated"), "--annotate-min", "1",
         str(out / "line.dat"), str(out / "branch.dat")])
    lines = [f"RTL coverage from {len(counts)} count files under {build}: Verilator's line and "
             f"branch points hit, limit {LIMIT:.0f} % of each; sources with points not hit "
             f"annotated in {out / 'annotated'}.", "",
             f"{'unit':<16}{'lines':>22}{'branches':>22}"]
    names = sorted(set(got["line"][1]) | set(got["branch"][1]))
    for unit in names + ["total"]:
        pair = [got[k][0] if unit == "total" else got[k][1].get(unit, [0, 0]) for k in KINDS]
        cells = [f"{rate(*c):6.1f} % ({c[0]:>5}/{c[1]:>5})" for c in pair]
        low = "  under the limit" if any(rate(*c) < LIMIT for c in pair) else ""
        lines.append(f"{unit:<16}{cells[0]:>22}{cells[1]:>22}{low}")
    short = [k for k in KINDS if rate(*got[k][0]) < LIMIT]
    lines += ["", f"Exclusions ({EXCLUSIONS.relative_to(ROOT)}):"]
    lines += [f"  {text}: {reason}" for text, reason in excluded]
    points, missing = cover_points(build)
    lines += ["", "Cover points of the test plan (entries of the cover report that hit it):"]
    lines += points + [""]
    lines += [f"FAIL: {k} coverage {rate(*got[k][0]):.1f} % is under {LIMIT:.0f} %"
              for k in short]
    lines += [f"FAIL: {p}" for p in missing]
    if not short and not missing:
        lines.append("PASS: line and branch coverage at the limit or over, every cover point hit")
    (out / "coverage_report.txt").write_text("\n".join(lines) + "\n")
    print("\n".join(lines))
    print(f"coverage report: {out / 'coverage_report.txt'}")
    return 1 if short or missing else 0


if __name__ == "__main__":
    try:
        sys.exit(main(Path(sys.argv[1] if len(sys.argv) > 1 else ROOT / "build" / "coverage")
                      .resolve()))
    except (RuntimeError, OSError, ValueError, IndexError) as exc:
        print(f"coverage: {exc}", file=sys.stderr)
        sys.exit(1)
