#!/usr/bin/env python3
"""Merge the coverage data of the last test run with verilator_coverage and check it against
the targets."""
import argparse
import collections
import glob
import os
import re
import subprocess
import sys

# Verilator line coverage marks every arm of an if or a case, and "block" for the rest.
BRANCH_ARMS = {"if", "else", "elsif", "case"}


def records(path):
    """Coverage points of a verilator_coverage data file as (keys, count)."""
    with open(path, errors="replace") as handle:
        for line in handle:
            if not line.startswith("C '"):
                continue
            body, count = line[3:].rstrip("\n").rsplit("' ", 1)
            fields = body.split("\x01")[1:]
            keys = dict(f.split("\x02", 1) for f in fields)
            yield keys, int(count)


def unit_of(path):
    match = re.search(r"(?:^|/)rtl/([^/]+)/", path)
    return match.group(1) if match else None


def declared_points():
    """Every cover point written in the bind modules and the RTL, by module and label."""
    points = set()
    for path in glob.glob("dv/cover/*.sv") + glob.glob("rtl/*/*.sv"):
        module = None
        with open(path) as handle:
            for line in handle:
                found = re.match(r"\s*module\s+(\w+)", line)
                if found:
                    module = found.group(1)
                found = re.search(r"`OKR_COVER\(\s*(\w+)", line)
                if found and module:
                    points.add((module, found.group(1)))
    return points


def passed_tests(out):
    """Tests of the run's summary that passed and are not marked xfail, as (config, name, seed),
    and the number of the others by result."""
    summary = os.path.join(out, "summary.txt")
    if not os.path.exists(summary):
        sys.exit(f"coverage: no test run in {out} (no summary.txt), run make test first")
    tests, others = [], collections.Counter()
    with open(summary) as handle:
        for line in handle:
            fields = line.split()
            if len(fields) < 2 or fields[0] not in ("PASS", "XPASS", "FAIL", "XFAIL", "ERROR"):
                continue
            if fields[0] == "PASS":
                tests.append(tuple(fields[1].rstrip(":").split("/")))
            else:
                others[fields[0]] += 1
    return tests, others


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--out", default="build/test", help="folder of the test run")
    parser.add_argument("--line-target", type=float, default=90.0)
    parser.add_argument("--branch-target", type=float, default=90.0)
    parser.add_argument("--report-only", action="store_true",
                        help="report missed targets without failing, while they are known issues")
    args = parser.parse_args()

    # MERGE
    # Only the tests that passed in the last run and are not marked xfail count, so that neither
    # a failing test nor the data of an earlier run reaches the figures.
    tests, others = passed_tests(args.out)
    inputs = [os.path.join(args.out, c, f"cov_{n}_{s}.dat") for c, n, s in tests]
    print(f"coverage: {len(inputs)} passed tests merged, left out {others['FAIL']} failed, "
          f"{others['ERROR']} runner errors, {others['XFAIL'] + others['XPASS']} marked xfail")
    missing = [p for p in inputs if not os.path.exists(p)]
    if not tests or missing:
        for path in missing:
            print(f"coverage: no data from a passed test, {path}")
        sys.exit("coverage: the test run has no usable coverage data")
    merged = os.path.join(args.out, "merged.dat")
    info = os.path.join(args.out, "merged.info")
    subprocess.run(["verilator_coverage", "--write", merged] + inputs, check=True)
    subprocess.run(["verilator_coverage", "--write-info", info, merged], check=True)
    subprocess.run(["verilator_coverage", "--annotate", os.path.join(args.out, "annotated"),
                    merged], check=True, stdout=subprocess.DEVNULL)

    # LINES, FROM THE LCOV FILE
    lines = collections.defaultdict(dict)
    source = None
    with open(info) as handle:
        for line in handle:
            if line.startswith("SF:"):
                source = line[3:].strip()
            elif line.startswith("DA:") and unit_of(source):
                number, count = line[3:].strip().split(",")[:2]
                key = (source, int(number))
                lines[unit_of(source)][key] = lines[unit_of(source)].get(key, 0) + int(count)

    # BRANCHES AND COVER POINTS, FROM THE MERGED DATA
    branches = collections.defaultdict(dict)
    points = collections.Counter()
    for keys, count in records(merged):
        page = keys.get("page", "")
        if page.startswith("v_line/") and unit_of(keys.get("f", "")):
            if keys.get("o") in BRANCH_ARMS:
                key = (keys["f"], int(keys["l"]), keys.get("n", ""), keys["o"])
                unit = unit_of(keys["f"])
                branches[unit][key] = branches[unit].get(key, 0) + count
        elif page.startswith("v_user/"):
            # Verilator names a parameterized module with a suffix, such as okr_output_cover__N2.
            module = page.split("/", 1)[1].split("__", 1)[0]
            points[(module, keys.get("o", ""))] += count

    # REPORT
    print(f"{'unit':10} {'lines':>22} {'branches':>22}")
    totals = [0, 0, 0, 0]
    misses = []
    for unit in sorted(set(lines) | set(branches)):
        line_hit = sum(1 for c in lines[unit].values() if c)
        branch_hit = sum(1 for c in branches[unit].values() if c)
        totals = [totals[0] + line_hit, totals[1] + len(lines[unit]),
                  totals[2] + branch_hit, totals[3] + len(branches[unit])]
        print(f"{unit:10} {percent(line_hit, len(lines[unit])):>22} "
              f"{percent(branch_hit, len(branches[unit])):>22}")
        misses += below(unit, "line", line_hit, len(lines[unit]), args.line_target)
        misses += below(unit, "branch", branch_hit, len(branches[unit]), args.branch_target)
    print(f"{'design':10} {percent(totals[0], totals[1]):>22} {percent(totals[2], totals[3]):>22}")
    misses += below("design", "line", totals[0], totals[1], args.line_target)
    misses += below("design", "branch", totals[2], totals[3], args.branch_target)
    for miss in misses:
        print(f"MISSED {miss}")
    failed = bool(misses)

    # Uncovered lines and branch arms, for the reader of the annotated sources
    listing = os.path.join(args.out, "coverage_misses.txt")
    with open(listing, "w") as handle:
        for unit in sorted(lines):
            for (source, number), count in sorted(lines[unit].items()):
                if not count:
                    handle.write(f"line   {source}:{number}\n")
        for unit in sorted(branches):
            for (source, number, _, arm), count in sorted(branches[unit].items()):
                if not count:
                    handle.write(f"branch {source}:{number} {arm}\n")
    print(f"coverage: uncovered lines and branches in {listing}, annotated sources in "
          f"{os.path.join(args.out, 'annotated')}")

    # A declared point that no build instantiated counts as missed.
    for point in declared_points():
        points[point] += 0
    hit = sorted(k for k, c in points.items() if c)
    missed = sorted(k for k, c in points.items() if not c)
    for module, name in hit:
        print(f"COVER hit    {module}.{name} ({points[(module, name)]})")
    for module, name in missed:
        print(f"COVER MISSED {module}.{name}")
    print(f"cover points: {len(hit)} hit, {len(missed)} missed")
    failed = failed or bool(missed)
    if not failed:
        print("coverage: targets met")
        return 0
    if args.report_only:
        print("coverage: targets missed, reported as a known issue")
        return 0
    print("coverage: targets missed")
    return 1


def below(unit, measure, hit, total, target):
    # A unit with no branches meets its branch target, but the design must have points.
    if (total == 0 and unit != "design") or (total and 100.0 * hit / total >= target):
        return []
    return [f"{unit} {measure} target {target:.0f}%"]


def percent(hit, total):
    return f"{100.0 * hit / total:5.1f}% ({hit}/{total})" if total else "no points"


if __name__ == "__main__":
    sys.exit(main())
