#!/usr/bin/env python3
"""Coverage report of one block from Verilator's merged data: line and branch
figures per RTL module (the lcov file of verilator_coverage --write-info), the
test plan's cover points (covergroup bins and cover properties of the block's
cover modules in the merged data file), the test runs and the exclusions; exits 1
on any miss or failure."""

import argparse
import collections
import fnmatch
import pathlib
import re
import sys

POINT_RE = re.compile(r"^C '(.*)' (\d+)$")
INFO_RE = re.compile(r"^(TN|SF|DA|BRDA|BRF|BRH|LF|LH|FN|FNDA|FNF|FNH):?(.*)$|^end_of_record$")


def fields(key):
    """Split a Verilator coverage key into its fields (\\001 name \\002 value)."""
    out = {}
    for part in key.split("\x01")[1:]:
        name, _, value = part.partition("\x02")
        out[name] = value
    return out


def point_id(key):
    """Name of a cover point: covergroup.coverpoint.bin for a covergroup bin, or
    <cover module>.<path below its bound instance> for a cover property."""
    f = fields(key)
    page = f.get("page", "")
    if page.startswith("v_covergroup/"):
        return f.get("h", "")
    if page.startswith("v_user/"):
        path = f.get("h", "").split(".")
        inst = next((i for i, p in enumerate(path) if p.startswith("u_cov")), None)
        if inst is None:
            return None
        below = ".".join(path[inst + 1:])
        for escaped, plain in (("__BRA__", "["), ("__KET__", "]"), ("__DOT__", ".")):
            below = below.replace(escaped, plain)
        return pathlib.Path(f.get("f", "")).stem + "." + below
    return None


def is_cover_point(key, cover_files):
    """A covergroup bin or a cover property of one of the block's cover modules."""
    f = fields(key)
    return f.get("f", "") in cover_files and \
        f.get("page", "").startswith(("v_user/", "v_covergroup/"))


def bound_cover_files(cover_files):
    """The cover module files bound into each RTL module: {module: {file}}."""
    defined, binds = {}, []
    for path in cover_files:
        text = re.sub(r"//.*", "", pathlib.Path(path).read_text())
        for name in re.findall(r"^\s*module\s+(\w+)", text, re.M):
            defined[name] = path
        binds += re.findall(r"^\s*bind\s+(\w+)\s+(\w+)", text, re.M)
    out = collections.defaultdict(set)
    for target, cover in binds:
        if cover in defined:
            out[target].add(defined[cover])
    return out


def wiring_only(path):
    """A module of instances and wiring only has no line for line coverage."""
    text = re.sub(r"//.*", "", pathlib.Path(path).read_text())
    return not re.search(r"\b(always\w*|assign|initial|function|task)\b", text)


def main():
    ap = argparse.ArgumentParser()
    ap.add_argument("--block", required=True)
    ap.add_argument("--out", required=True)
    ap.add_argument("--runs", required=True)
    ap.add_argument("--tests", required=True)
    ap.add_argument("--plain-tests", default="")
    ap.add_argument("--known", required=True)
    ap.add_argument("--modules", required=True)
    ap.add_argument("--cover-sv", required=True)
    ap.add_argument("--points", required=True)
    ap.add_argument("--exclusions", required=True)
    ap.add_argument("--line-goal", type=float, required=True)
    ap.add_argument("--branch-goal", type=float, required=True)
    args = ap.parse_args()
    cover_files = set(args.cover_sv.split())
    line_goal, branch_goal = args.line_goal, args.branch_goal
    out = pathlib.Path(args.out)
    errors = []
    report = []

    # ---- test runs
    known = set()
    for line in open(args.known):
        name = line.split("#")[0].strip()
        if name:
            known.add(name)
    tests = args.tests.split()
    if not tests:
        errors.append("no test to run")
    report.append("Test runs")
    for t in tests:
        run = pathlib.Path(args.runs) / t
        result = (run / f"{t}.result").read_text().strip() if (run / f"{t}.result").exists() else "none"
        has_dat = (run / f"{t}.dat").exists()
        note = ""
        if result != "PASS":
            if t in known:
                note = "known issue: failure does not fail coverage"
            else:
                errors.append(f"test {t} failed (log: {run / (t + '.log')})")
        if not has_dat:
            errors.append(f"test {t} wrote no coverage data")
        report.append(f"  {t:24s} {result:5s} data {'yes' if has_dat else 'MISSING'}  {note}")
    for t in args.plain_tests.split():
        report.append(f"  {t:24s} not measured (plain build, <bench>_NOCOV)")

    # Cover module files with data, read again below with their counts.
    with_data = set()
    for line in open(out / "merged.dat"):
        m = POINT_RE.match(line.rstrip("\n"))
        if m and is_cover_point(m.group(1), cover_files):
            with_data.add(fields(m.group(1)).get("f", ""))
    bound = bound_cover_files(cover_files)

    # ---- RTL modules and lcov figures
    modules = []
    if not args.modules.split():
        errors.append("no module to measure")
    for path in args.modules.split():
        text = pathlib.Path(path).read_text()
        if re.search(r"^\s*module\s", text, re.M):
            modules.append(path)
    lines = collections.defaultdict(dict)
    branches = collections.defaultdict(dict)
    current = None
    for n, line in enumerate(open(out / "merged.info"), 1):
        line = line.rstrip("\n")
        m = INFO_RE.match(line)
        if not m:
            errors.append(f"merged.info:{n}: unparsed line: {line}")
            continue
        tag, value = m.group(1), m.group(2)
        if tag == "SF":
            current = value
        elif tag == "DA":
            num, count = value.split(",")[:2]
            lines[current][int(num)] = max(lines[current].get(int(num), 0), int(count))
        elif tag == "BRDA":
            num, block, branch, count = value.split(",")
            key = (int(num), block, branch, len(branches[current]))
            branches[current][key] = 0 if count == "-" else int(count)

    report.append("")
    report.append("Line and branch coverage, merged over every test run")
    report.append(f"  {'module':28s} {'lines':>13s} {'%':>6s} {'branches':>13s} {'%':>6s}  result")
    n_pass = n_fail = 0
    for path in modules:
        name = pathlib.Path(path).stem
        ln, br = lines.get(path), branches.get(path, {})
        if not ln and wiring_only(path) and bound.get(name, set()) & with_data:
            n_pass += 1
            report.append(f"  {name:28s} {'0/0':>13s}        {'0/0':>13s}         pass "
                          "(instances only; simulated: its bound cover module has data)")
            continue
        if not ln:
            n_fail += 1
            errors.append(f"module {name}: no coverage data")
            report.append(f"  {name:28s} {'no data':>13s}                               FAIL")
            continue
        l_hit, l_all = sum(1 for c in ln.values() if c), len(ln)
        b_hit, b_all = sum(1 for c in br.values() if c), len(br)
        l_pct = 100.0 * l_hit / l_all
        b_pct = 100.0 * b_hit / b_all if b_all else 100.0
        ok = l_pct >= line_goal and b_pct >= branch_goal
        n_pass += ok
        n_fail += not ok
        if not ok:
            errors.append(f"module {name}: lines {l_pct:.1f} %, branches {b_pct:.1f} %")
        report.append(f"  {name:28s} {l_hit:6d}/{l_all:<6d} {l_pct:6.1f} {b_hit:6d}/{b_all:<6d} "
                      f"{b_pct:6.1f}  {'pass' if ok else 'FAIL'}")
    report.append(f"  goal: {line_goal:g} % of lines and {branch_goal:g} % of branches in each module")

    # ---- cover points of the merged data
    hits = collections.defaultdict(int)
    for n, line in enumerate(open(out / "merged.dat"), 1):
        line = line.rstrip("\n")
        if n == 1 and line.startswith("# SystemC::Coverage"):
            continue
        m = POINT_RE.match(line)
        if not m:
            errors.append(f"merged.dat:{n}: unparsed line: {line[:80]}")
            continue
        if not is_cover_point(m.group(1), cover_files):
            continue
        pid = point_id(m.group(1))
        if pid is None:
            errors.append(f"merged.dat:{n}: cover point without a name: {line[:80]}")
            continue
        hits[pid] += int(m.group(2))

    # Which test hits which cover point, from each run's own data.
    by_test = collections.defaultdict(set)
    for t in tests:
        dat = pathlib.Path(args.runs) / t / f"{t}.dat"
        if not dat.exists():
            continue
        for line in open(dat):
            m = POINT_RE.match(line.rstrip("\n"))
            if m and int(m.group(2)) and is_cover_point(m.group(1), cover_files):
                by_test[point_id(m.group(1))].add(t)

    report.append("")
    report.append("Cover points of the test plan (pattern: hit bins / bins; tests that hit them)")
    claimed = set()
    p_hit = p_miss = 0
    for n, line in enumerate(open(args.points), 1):
        line = line.strip()
        if not line or line.startswith("#"):
            continue
        parts = [p.strip() for p in line.split("|")]
        if len(parts) != 2:
            errors.append(f"{args.points}:{n}: expected 'pattern | cover point': {line}")
            continue
        pattern, what = parts
        match = [p for p in hits if fnmatch.fnmatchcase(p, pattern)]
        claimed.update(match)
        hit = sum(1 for p in match if hits[p])
        ok = bool(match) and hit == len(match)
        p_hit += ok
        p_miss += not ok
        hit_by = sorted(set().union(*[by_test[p] for p in match]) if match else set())
        report.append(f"  {'hit ' if ok else 'MISS'} {hit:3d}/{len(match):<3d} {pattern:44s} {what}")
        report.append(f"         tests: {', '.join(hit_by) if hit_by else 'none'}")
        for p in sorted(match):
            if not hits[p]:
                report.append(f"         missed: {p}")
        if not ok:
            errors.append(f"cover point missed: {what} ({pattern})")
    for p in sorted(set(hits) - claimed):
        errors.append(f"cover point {p} is in no line of {args.points}")

    # ---- exclusions: each group of coverage_off lines has its reason in the
    # comment lines just before it
    report.append("")
    report.append(f"Exclusions ({args.exclusions})")
    reason = []
    in_group = False
    n_excl = 0
    for n, line in enumerate(open(args.exclusions), 1):
        line = line.strip()
        if line.startswith("//"):
            if in_group:
                reason = []
            in_group = False
            reason.append(line[2:].strip())
        elif line.startswith("coverage_off"):
            in_group = True
            n_excl += 1
            if not reason:
                errors.append(f"{args.exclusions}:{n}: exclusion without a reason")
            report.append(f"  {line}\n      reason: {' '.join(reason)}")
        elif line and line != "`verilator_config":
            errors.append(f"{args.exclusions}:{n}: unparsed line: {line}")
            reason, in_group = [], False
        elif not line:
            reason, in_group = [], False
    if n_excl == 0:
        report.append("  none")

    if errors:
        report.append("")
        report.append("Failures")
        report.extend(f"  {e}" for e in errors)
    report.append("")
    report.append(f"coverage {args.block}: {n_pass} modules passed, {n_fail} failed; "
                  f"cover points: {p_hit} hit, {p_miss} missed")
    text = "\n".join(report) + "\n"
    (out / "report.txt").write_text(text)
    sys.stdout.write(text)
    return 1 if errors else 0


if __name__ == "__main__":
    sys.exit(main())
