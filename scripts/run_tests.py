#!/usr/bin/env python3
"""Build one Verilator binary per configuration and run the test list."""
import argparse
import concurrent.futures
import os
import re
import subprocess
import sys

import tile_lib

# Configuration: testbench top, its file list, build variant, rows, columns.
CONFIGS = {
    "df2x2": ("tb_router", "dv/dv.f", 0, 2, 2),
    "clos2x2": ("tb_router", "dv/dv.f", 1, 2, 2),
    "df4x4": ("tb_router", "dv/dv.f", 0, 4, 4),
    "clos4x4": ("tb_router", "dv/dv.f", 1, 4, 4),
    "df8x8": ("tb_router", "dv/dv.f", 0, 8, 8),
    "clos8x8": ("tb_router", "dv/dv.f", 1, 8, 8),
    "ibuf_df": ("tb_ibuf", "dv/unit/ibuf/ibuf.f", 0, 2, 2),
    "ibuf_clos": ("tb_ibuf", "dv/unit/ibuf/ibuf.f", 1, 2, 2),
    "route_df": ("tb_route", "dv/unit/route/route.f", 0, 4, 4),
    "route_clos": ("tb_route", "dv/unit/route/route.f", 1, 4, 4),
    "swout_df": ("tb_swout", "dv/unit/swout/swout.f", 0, 4, 4),
    "swout_clos": ("tb_swout", "dv/unit/swout/swout.f", 1, 4, 4),
    "regs_df": ("tb_regs", "dv/unit/regs/regs.f", 0, 2, 2),
    "regs_clos": ("tb_regs", "dv/unit/regs/regs.f", 1, 4, 4),
}

# At radix 64 the tile is compiled once, as a library shared by its 64 instances.
TILE_LIB_CONFIGS = {"df8x8", "clos8x8"}

FLAGS = ["--assert", "-O2", "-Wno-fatal", "-Wno-lint", "-Wno-style", "--x-assign", "unique",
         "--x-initial", "unique"]


def read_list(path, only, seeds):
    tests = []
    with open(path) as handle:
        for number, line in enumerate(handle, 1):
            line = line.split("#", 1)[0].strip()
            if not line:
                continue
            fields = line.split()
            if len(fields) not in (3, 4) or fields[0] not in CONFIGS:
                sys.exit(f"{path}:{number}: cannot parse '{line}'")
            if len(fields) == 4 and fields[3] != "xfail":
                sys.exit(f"{path}:{number}: unknown marker '{fields[3]}'")
            test = {"config": fields[0], "name": fields[1], "seed": int(fields[2]),
                    "xfail": len(fields) == 4}
            if only and not re.search(only, f"{test['config']}/{test['name']}/{test['seed']}"):
                continue
            tests.append(test)
    # A seed range replaces the listed seeds of each selected test, for seed sweeps.
    if seeds:
        first, _, last = seeds.partition("-")
        names = sorted({(t["config"], t["name"]) for t in tests})
        tests = [{"config": c, "name": n, "seed": s, "xfail": False}
                 for c, n in names for s in range(int(first), int(last or first) + 1)]
    return tests


def build(config, out, threads):
    top, filelist, variant, rows, cols = CONFIGS[config]
    obj = os.path.join(out, config)
    rtl = ["-f", "rtl/okr_common.f", "-f", "rtl/okr_router.f"]
    os.makedirs(obj, exist_ok=True)
    # The testbench's test tasks are inlined into one very large coroutine in the root class,
    # which takes minutes to compile optimized. It is compiled without optimization, and the
    # design and the BFMs with -O1.
    with open(os.path.join(obj, "opt.mk"), "w") as handle:
        handle.write(f"OPT_FAST := -O1\nOPT_SLOW := -O1\nOPT_GLOBAL := -O1\n"
                     f"V{top}___024root__%.o: OPT_FAST := -O0\n"
                     f"V{top}___024root__%.o: VK_PCH_I_FAST := -include V{top}__pch.h\n")
    with open(os.path.join(obj, "build.log"), "w") as log:
        if config in TILE_LIB_CONFIGS:
            rtl = tile_lib.build(obj, FLAGS, variant, rows, cols, threads, log)
            if rtl is None:
                return config, False
        cmd = (["verilator", "--main", "--exe", "--timing"] + FLAGS +
               ["--Mdir", obj, "-o", "tb", "--top-module", top,
                f"-GBuild={variant}", f"-GNumRows={rows}", f"-GNumCols={cols}"] +
               rtl + ["-f", filelist, "lint/verilator.vlt"])
        result = subprocess.run(cmd, stdout=log, stderr=subprocess.STDOUT)
        if result.returncode == 0:
            result = subprocess.run(["make", "-C", obj, "-f", f"V{top}.mk", "-f", "opt.mk",
                                     f"-j{threads}"], stdout=log, stderr=subprocess.STDOUT)
    return config, result.returncode == 0


def run(test, out, timeout):
    binary = os.path.join(out, test["config"], "tb")
    tag = f"{test['config']}/{test['name']}/{test['seed']}"
    log_path = os.path.join(out, test["config"], f"{test['name']}_{test['seed']}.log")
    cmd = [binary, f"+test={test['name']}", f"+seed={test['seed']}", "+verilator+rand+reset+2",
           f"+verilator+seed+{test['seed'] + 1}"]
    try:
        result = subprocess.run(cmd, capture_output=True, text=True, timeout=timeout)
        text = result.stdout + result.stderr
        code = result.returncode
    except subprocess.TimeoutExpired as expired:
        text = (expired.stdout or b"").decode(errors="replace") + "\nwall-clock time-out\n"
        code = -1
    with open(log_path, "w") as log:
        log.write(text)
    passed = [l for l in text.splitlines() if l.startswith("TEST PASSED")]
    failed = [l for l in text.splitlines() if l.startswith("TEST FAILED")]
    metrics = [l for l in text.splitlines() if l.startswith("METRIC ")]
    ok = code == 0 and len(passed) == 1 and not failed
    reason = failed[0] if failed else ("no result line" if not passed else f"exit code {code}")
    return tag, test["xfail"], ok, reason, metrics, log_path


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--list", default="dv/tests.list")
    parser.add_argument("--out", default="build/test")
    parser.add_argument("--only", default="")
    parser.add_argument("--jobs", type=int, default=os.cpu_count() or 2)
    parser.add_argument("--timeout", type=int, default=1200)
    parser.add_argument("--seeds", default="", help="seed range such as 1-50")
    args = parser.parse_args()

    tests = read_list(args.list, args.only, args.seeds)
    if not tests:
        sys.exit("no tests selected")
    configs = sorted({t["config"] for t in tests})
    os.makedirs(args.out, exist_ok=True)

    # BUILD
    threads = max(1, args.jobs // len(configs))
    broken = set()
    with concurrent.futures.ThreadPoolExecutor(max_workers=len(configs)) as pool:
        for config, ok in pool.map(lambda c: build(c, args.out, threads), configs):
            print(f"BUILD {'ok    ' if ok else 'FAILED'} {config}", flush=True)
            if not ok:
                broken.add(config)

    # RUN
    failures = 0
    lines = []
    runnable = [t for t in tests if t["config"] not in broken]
    for test in tests:
        if test["config"] in broken:
            failures += 1
            lines.append(f"FAIL  {test['config']}/{test['name']}/{test['seed']}: build failed")
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        for tag, xfail, ok, reason, metrics, log_path in pool.map(
                lambda t: run(t, args.out, args.timeout), runnable):
            if ok:
                status = "XPASS" if xfail else "PASS "
            elif xfail:
                status = "XFAIL"
            else:
                status = "FAIL "
                failures += 1
            line = f"{status} {tag}" + ("" if ok else f": {reason} ({log_path})")
            print(line, flush=True)
            lines.append(line)
            for metric in metrics:
                lines.append(f"{metric} [{tag}]")
                print(f"  {metric}", flush=True)

    with open(os.path.join(args.out, "summary.txt"), "w") as handle:
        handle.write("\n".join(lines) + "\n")
    print(f"{len(tests)} tests, {failures} unexpected failures")
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
