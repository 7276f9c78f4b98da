#!/usr/bin/env python3
"""Merge the coverage data of a test run with verilator_coverage and check it against the targets."""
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


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--out", default="build/coverage", help="folder of the test run")
    parser.add_argument("--line-target", type=float, default=90.0)
    parser.add_argument("--branch-target", type=float, default=90.0)
    parser.add_argument("--report-only", action="store_true",
                        help="report missed targets without failing, while they are known issues")
    args = parser.parse_args()

    # MERGE
    inputs = sorted(glob.glob(os.path.join(args.out, "*", "cov_*.dat")))
    if not inputs:
        sys.exit(f"coverage: no coverage data under {args.out}")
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
                key = (keys["f"], keys["l"], keys.get("n"), keys["o"])
                unit = unit_of(keys["f"])
                branches[unit][key] = branches[unit].get(key, 0) + count
        elif page.startswith("v_user/"):
            # Verilator names a parameterized module with a suffix, such as okr_output_cover__N2.
            module = page.split("/", 1)[1].split("__", 1)[0]
            points[(module, keys.get("o", ""))] += count

    # REPORT
    failed = False
    print(f"{'unit':10} {'lines':>22} {'branches':>22}")
    totals = [0, 0, 0, 0]
    for unit in sorted(set(lines) | set(branches)):
        line_hit = sum(1 for c in lines[unit].values() if c)
        branch_hit = sum(1 for c in branches[unit].values() if c)
        totals = [totals[0] + line_hit, totals[1] + len(lines[unit]),
                  totals[2] + branch_hit, totals[3] + len(branches[unit])]
        print(f"{unit:10} {percent(line_hit, len(lines[unit])):>22} "
              f"{percent(branch_hit, len(branches[unit])):>22}")
    print(f"{'design':10} {percent(totals[0], totals[1]):>22} {percent(totals[2], totals[3]):>22}")
    line_pct = 100.0 * totals[0] / max(totals[1], 1)
    branch_pct = 100.0 * totals[2] / max(totals[3], 1)
    if line_pct < args.line_target or totals[1] == 0:
        print(f"MISSED line target {args.line_target:.0f}%")
        failed = True
    if branch_pct < args.branch_target or totals[3] == 0:
        print(f"MISSED branch target {args.branch_target:.0f}%")
        failed = True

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


def percent(hit, total):
    return f"{100.0 * hit / total:5.1f}% ({hit}/{total})" if total else "no points"


if __name__ == "__main__":
    sys.exit(main())
