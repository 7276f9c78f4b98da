#!/usr/bin/env python3
"""Draw one-line RTL faults into the mutant table, and run them against their tests.

The faults are deliberate test bugs. Each is applied to a copy of the repository,
never to the product.
"""
import argparse
import concurrent.futures
import csv
import os
import re
import shutil
import subprocess
import sys

TABLE = "dv/mutants/mutants.tsv"
FIELDS = ["id", "unit", "kind", "file", "line", "old", "new", "test", "waiver"]

# Fault operators, tried in this order on a drawn line.
OPERATORS = [
    (r"==", "!="),
    (r"!=", "=="),
    (r"&&", "||"),
    (r"\|\|", "&&"),
    (r" < ", " <= "),
    (r" > ", " >= "),
    (r" >= ", " > "),
    (r"\+ *1'b1", "- 1'b1"),
    (r"\+ 1(?![\w'])", "+ 2"),
    (r"- 1(?![\w'])", "- 2"),
    (r"1'b1", "1'b0"),
    (r"1'b0", "1'b1"),
    (r"\|", "&"),
    (r"&", "|"),
    (r"!(?=[a-z_(])", ""),
    (r"~(?=[a-z_(])", ""),
]

CONTROL = re.compile(r"\b(if|else|case)\b|valid|ready|grant|state|credit|lock|empty|full|"
                     r"owner|drain|session|count|_q\b")
SKIP = re.compile(r"^\s*(//|`|import|module|endmodule|input|output|parameter|localparam|"
                  r"typedef|logic|end|begin|always|for\s*\(|if\s*\(!rst_ni\)|"
                  r"assign\s+\w+\s*=\s*'0;)|OKR_ASSERT|OKR_COVER|\$error|\$display")


def candidate_lines(unit_dirs):
    control, data = [], []
    for unit in unit_dirs:
        for name in sorted(os.listdir(os.path.join("rtl", unit))):
            if not name.endswith(".sv"):
                continue
            path = os.path.join("rtl", unit, name)
            with open(path) as handle:
                for number, text in enumerate(handle, 1):
                    if not text.strip() or SKIP.search(text):
                        continue
                    if mutate(text) is None:
                        continue
                    entry = (unit, path, number)
                    (control if CONTROL.search(text) else data).append(entry)
    return control, data


def mutate(text):
    for pattern, replacement in OPERATORS:
        if re.search(pattern, text):
            return re.sub(pattern, replacement, text, count=1)
    return None


def shuf(entries, seed, count):
    lines = "\n".join(f"{u}\t{p}\t{n}" for u, p, n in entries) + "\n"
    source = f"<(yes {seed})"
    result = subprocess.run(["bash", "-c", f"shuf -n {count} --random-source={source}"],
                            input=lines, capture_output=True, text=True, check=True)
    return [tuple(l.split("\t")) for l in result.stdout.splitlines()]


NOTE = ("# Deliberate test bugs. Each row is a one-line fault that is applied to a copy of the\n"
        "# repository and run against its test, to show that the test catches it.\n")


def load():
    if not os.path.exists(TABLE):
        return []
    with open(TABLE) as handle:
        lines = [l for l in handle if not l.startswith("#")]
    return list(csv.DictReader(lines, delimiter="\t"))


def save(rows):
    with open(TABLE, "w", newline="") as handle:
        handle.write(NOTE)
        writer = csv.DictWriter(handle, FIELDS, delimiter="\t", lineterminator="\n")
        writer.writeheader()
        writer.writerows(rows)


def draw(args):
    rows = load()
    taken = {(r["file"], r["line"]) for r in rows}
    per_unit = args.count // len(args.units)
    picked = []
    for index, unit in enumerate(args.units):
        control, data = candidate_lines([unit])
        control = [e for e in control if (e[1], str(e[2])) not in taken]
        data = [e for e in data if (e[1], str(e[2])) not in taken]
        # Alternate which kind gets the odd share, so that half the faults are in control logic.
        n_control = (per_unit + (index % 2)) // 2
        picked += [("control", e) for e in shuf(control, f"{args.seed}-{unit}", n_control)]
        picked += [("data", e) for e in shuf(data, f"{args.seed}-{unit}", per_unit - n_control)]
    next_id = max([int(r["id"][1:]) for r in rows] + [0]) + 1
    for kind, (unit, path, number) in picked:
        with open(path) as handle:
            old = handle.read().splitlines()[int(number) - 1]
        rows.append({"id": f"M{next_id:02d}", "unit": unit, "kind": kind, "file": path,
                     "line": number, "old": old.strip(), "new": mutate(old).strip(),
                     "test": args.test})
        next_id += 1
    save(rows)
    print(f"{len(picked)} rows added to {TABLE}")


def apply(row, root):
    path = os.path.join(root, row["file"])
    with open(path) as handle:
        lines = handle.read().split("\n")
    index = int(row["line"]) - 1
    if index >= len(lines) or lines[index].strip() != row["old"]:
        # The line may have moved. It is gone only if the old text is no longer in the file once.
        matches = [i for i, text in enumerate(lines) if text.strip() == row["old"]]
        if len(matches) != 1:
            return False
        index = matches[0]
    indent = lines[index][: len(lines[index]) - len(lines[index].lstrip())]
    lines[index] = indent + row["new"]
    with open(path, "w") as handle:
        handle.write("\n".join(lines))
    return True


def run_one(row, selection, pool_fds, jobs, coverage):
    work = os.path.join("build", "mutants", row["id"])
    shutil.rmtree(work, ignore_errors=True)
    os.makedirs(work)
    # The copy is the committed tree, so that work in progress never reaches a mutant.
    subprocess.run(f"git archive HEAD | tar -x -C {work}", shell=True, check=True)
    if not apply(row, work):
        return row, "GONE    ", False, []
    result = subprocess.run(["python3", "scripts/run_tests.py", "--out", "build/test",
                             "--only", selection, "--jobs", str(jobs), "--timeout", "900",
                             "--jobserver", ",".join(str(fd) for fd in pool_fds)]
                            + (["--coverage"] if coverage else []),
                            cwd=work, capture_output=True, text=True, pass_fds=pool_fds)
    text = result.stdout
    with open(os.path.join(work, "result.txt"), "w") as handle:
        handle.write(text + result.stderr)
    # Only the result is kept: a CI run builds every mutant and must fit a small disk.
    shutil.rmtree(os.path.join(work, "build"), ignore_errors=True)
    # Only a failed check kills: a TEST FAILED line (the testbench's cycle watchdog among them)
    # or a simulator error such as a failed assertion. A wall-clock time-out, a build failure
    # or a crash with no message is no kill.
    fails = [l for l in text.splitlines() if l.startswith("FAIL ")]
    killers = [l.split()[1].rstrip(":") for l in fails
               if ("TEST FAILED" in l or "%Error" in l) and "wall-clock time-out" not in l]
    # An xfail test reports XFAIL, never FAIL, so it cannot kill a mutant.
    if " tests, " not in text or "\nERROR " in "\n" + text:
        return row, "NORUN   ", False, []
    if "BUILD FAILED" in text:
        return row, "NOBUILD ", False, []
    if killers:
        return row, "KILLED  ", True, killers
    return row, "SURVIVED", False, []


def run(args):
    rows = [r for r in load() if (not args.units or r["unit"] in args.units)
            and (not args.ids or r["id"] in args.ids) and not r.get("waiver")]
    for row in [r for r in rows if r["id"] in (args.skip or [])]:
        print(f"{row['id']} SKIPPED  known survivor, listed in the README")
    rows = [r for r in rows if r["id"] not in (args.skip or [])]
    if not rows:
        sys.exit("no mutants selected")
    # Every build and test of every mutant shares one pool of job tokens.
    pool_fds = os.pipe()
    os.write(pool_fds[1], b"+" * args.jobs)
    os.environ.setdefault("CCACHE_DIR", os.path.abspath(os.path.join("build", "ccache")))
    survivors = 0
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.parallel) as pool:
        for row, status, killed, killers in pool.map(
                lambda r: run_one(r, args.test or r["test"], pool_fds, args.jobs, args.coverage),
                rows):
            survivors += 0 if killed else 1
            print(f"{row['id']} {status} {row['file']}:{row['line']}  {row['old']}  ->  "
                  f"{row['new']}", flush=True)
            if killers:
                print(f"    killed by {' '.join(sorted(killers))}", flush=True)
    print(f"{len(rows)} mutants, {survivors} not killed")
    return 1 if survivors else 0


def main():
    parser = argparse.ArgumentParser()
    sub = parser.add_subparsers(dest="command", required=True)
    d = sub.add_parser("draw")
    d.add_argument("--units", nargs="+", required=True)
    d.add_argument("--count", type=int, required=True)
    d.add_argument("--seed", default="okeechobee")
    d.add_argument("--test", required=True, help="regex of the catching tests (config/name)")
    r = sub.add_parser("run")
    r.add_argument("--units", nargs="*")
    r.add_argument("--ids", nargs="*")
    r.add_argument("--jobs", type=int, default=os.cpu_count() or 2,
                   help="job tokens shared by all mutants")
    r.add_argument("--parallel", type=int, default=4, help="mutants run at once")
    r.add_argument("--test", default="", help="run every mutant against this selection instead")
    r.add_argument("--skip", nargs="*", help="known survivors left out of this run")
    # Built as make test builds, a mutant's copy reuses the test binaries' compiled objects.
    r.add_argument("--coverage", action="store_true", help="build with coverage, as make test")
    args = parser.parse_args()
    return draw(args) if args.command == "draw" else run(args)


if __name__ == "__main__":
    sys.exit(main())
