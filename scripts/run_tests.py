#!/usr/bin/env python3
"""Build one Verilator binary per configuration and run the test list."""
import argparse
import os
import queue
import re
import select
import shutil
import subprocess
import sys
import threading
import time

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

# At radix 16 and 64 the tile is compiled once, as a library shared by all its instances.
# Verilator schedules a flat radix-16 router tile by tile, so its tile code is emitted 16 times.
TILE_LIB_CONFIGS = {"df4x4", "clos4x4", "regs_clos", "df8x8", "clos8x8"}

# Rough CPU seconds of each build with coverage, so that the longest builds start first.
BUILD_COST = {"df4x4": 700, "clos4x4": 700, "df2x2": 600, "clos2x2": 600, "swout_df": 500,
              "swout_clos": 500, "regs_df": 500, "regs_clos": 300, "ibuf_df": 150,
              "ibuf_clos": 150, "route_df": 80, "route_clos": 80}

# The RAM wrappers' flop model drives unknown read data wherever the macros do.
FLAGS = ["--assert", "-O2", "-Wno-fatal", "-Wno-lint", "-Wno-style", "--x-assign", "unique",
         "--x-initial", "unique", "+define+OKR_RAM_X_UNREAD"]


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


class JobPool:
    """A GNU make jobserver shared by every build and test, so that no core idles."""

    def __init__(self, jobs, shared=""):
        self.jobs = jobs
        if shared:
            self.read_fd, self.write_fd = (int(fd) for fd in shared.split(","))
        else:
            self.read_fd, self.write_fd = os.pipe()
            os.write(self.write_fd, b"+" * jobs)

    # Make sets the pipe non-blocking, so a read waits in select until a token is there.
    def acquire(self):
        while True:
            try:
                token = os.read(self.read_fd, 1)
            except BlockingIOError:
                select.select([self.read_fd], [], [])
                continue
            if token:
                return token
            sys.exit("job pool closed")

    def release(self, token):
        os.write(self.write_fd, token)

    def make_env(self):
        env = dict(os.environ)
        env["MAKEFLAGS"] = f"-j{self.jobs} --jobserver-auth={self.read_fd},{self.write_fd}"
        env.pop("MAKELEVEL", None)
        # Builds that differ in one module, such as the mutants, share most of their objects.
        if shutil.which("ccache"):
            env["OBJCACHE"] = "ccache"
            env.setdefault("CCACHE_DIR", os.path.abspath(os.path.join("build", "ccache")))
            env["CCACHE_BASEDIR"] = os.getcwd()
            env["CCACHE_SLOPPINESS"] = "pch_defines,time_macros,include_file_mtime,include_file_ctime"
        return env


def timed(cmd, **kwargs):
    """Run a command and return its exit code and the CPU seconds of it and its children."""
    process = subprocess.Popen(cmd, **kwargs)
    _, status, usage = os.wait4(process.pid, 0)
    process.returncode = os.waitstatus_to_exitcode(status)
    return process.returncode, usage.ru_utime + usage.ru_stime


def prune(obj):
    """Remove the generated C++ and the intermediate objects once the binary is linked. They
    take nearly all of a build folder, and a CI run with a build per mutant must fit a small
    disk. ccache keeps the compiled objects for the next build. The sources stay, because the
    coverage report reads them."""
    for folder, _, names in os.walk(obj):
        for name in names:
            if name.endswith((".o", ".a", ".gch", ".d", ".cpp", ".h")):
                os.remove(os.path.join(folder, name))


# One tile library per build variant and size, shared by every testbench of that size.
TILE_LIBS = {}
TILE_LOCK = threading.Lock()


def tile_library(variant, rows, cols, out, pool, make_kwargs, cover):
    """Build the tile library of a variant and size once, and return its sources and the CPU
    seconds it took (none for the testbenches that reuse it)."""
    key = (variant, rows, cols)
    with TILE_LOCK:
        lock = TILE_LIBS.setdefault(key, {"lock": threading.Lock()})["lock"]
    with lock:
        entry = TILE_LIBS[key]
        if "rtl" in entry:
            return entry["rtl"], 0.0, 0.0
        folder = os.path.join(out, f"tile_{'clos' if variant else 'df'}{rows}x{cols}")
        os.makedirs(folder, exist_ok=True)
        # The long radix-64 runs repay an optimized tile.
        opt = "-O2" if rows * cols == 64 else "-O1"
        token = pool.acquire()
        try:
            with open(os.path.join(folder, "build.log"), "w") as log:
                rtl, verilate, cpu = tile_lib.build(folder, FLAGS, variant, rows, cols,
                                                    make_kwargs, log, cover, timed, opt)
        finally:
            pool.release(token)
        if rtl is not None:
            entry["rtl"] = rtl
            entry["folder"] = folder
        return rtl, verilate, cpu


def build(config, out, pool, coverage):
    top, filelist, variant, rows, cols = CONFIGS[config]
    obj = os.path.join(out, config)
    rtl = ["-f", "rtl/okr_common.f", "-f", "rtl/okr_router.f"]
    os.makedirs(obj, exist_ok=True)
    # The testbench's test tasks are inlined into one very large coroutine in the root class,
    # which takes minutes to compile optimized. It is compiled without optimization, as is the
    # slow code that runs once at start, and the design and the BFMs with -O1.
    with open(os.path.join(obj, "opt.mk"), "w") as handle:
        handle.write(f"OPT_FAST := -O1\nOPT_SLOW := -O0\nOPT_GLOBAL := -O1\n"
                     f"V{top}___024root__%.o: OPT_FAST := -O0\n"
                     f"V{top}___024root__%.o: VK_PCH_I_FAST := -include V{top}__pch.h\n")
    # Verilator runs on one token of the pool, and make then shares the pool through the
    # jobserver, its first job on that same token.
    make_kwargs = {"env": pool.make_env(), "pass_fds": (pool.read_fd, pool.write_fd)}
    cover = (["--coverage-line", "--coverage-user", "-f", "dv/cover/cover.f",
              "dv/cover/cover.vlt"] if coverage else [])
    start = time.monotonic()
    verilate = 0.0
    cpu = 0.0
    code = 0
    if config in TILE_LIB_CONFIGS:
        rtl, verilate, cpu = tile_library(variant, rows, cols, out, pool, make_kwargs, cover)
        code = 0 if rtl is not None else 1
    token = pool.acquire()
    try:
        with open(os.path.join(obj, "build.log"), "w") as log:
            if code != 0:
                log.write("the tile library did not build\n")
            if code == 0:
                cmd = (["verilator", "--main", "--exe", "--timing"] + FLAGS +
                       ["--Mdir", obj, "-o", "tb", "--top-module", top,
                        f"-GBuild={variant}", f"-GNumRows={rows}", f"-GNumCols={cols}"] +
                       rtl + ["-f", filelist, "lint/verilator.vlt"] + cover)
                code, seconds = timed(cmd, stdout=log, stderr=subprocess.STDOUT)
                verilate += seconds
                cpu += seconds
            if code == 0:
                code, seconds = timed(["make", "-C", obj, "-f", f"V{top}.mk", "-f", "opt.mk"],
                                      stdout=log, stderr=subprocess.STDOUT, **make_kwargs)
                cpu += seconds
            if code == 0:
                prune(obj)
    finally:
        pool.release(token)
    return config, code == 0, verilate, cpu, time.monotonic() - start


def run(test, out, timeout, pool):
    binary = os.path.join(out, test["config"], "tb")
    tag = f"{test['config']}/{test['name']}/{test['seed']}"
    log_path = os.path.join(out, test["config"], f"{test['name']}_{test['seed']}.log")
    cover_path = os.path.join(out, test["config"], f"cov_{test['name']}_{test['seed']}.dat")
    cmd = [binary, f"+test={test['name']}", f"+seed={test['seed']}", "+verilator+rand+reset+2",
           f"+verilator+seed+{test['seed'] + 1}", f"+verilator+coverage+file+{cover_path}"]
    token = pool.acquire()
    start = time.monotonic()
    timed_out = False
    try:
        result = subprocess.run(cmd, capture_output=True, text=True, timeout=timeout)
        text = result.stdout + result.stderr
        code = result.returncode
    except subprocess.TimeoutExpired as expired:
        text = (expired.stdout or b"").decode(errors="replace") + "\nwall-clock time-out\n"
        code = -1
        timed_out = True
    finally:
        pool.release(token)
    seconds = time.monotonic() - start
    with open(log_path, "w") as log:
        log.write(text)
    passed = [l for l in text.splitlines() if l.startswith("TEST PASSED")]
    failed = [l for l in text.splitlines() if l.startswith("TEST FAILED")]
    metrics = [l for l in text.splitlines() if l.startswith("METRIC ")]
    ok = code == 0 and len(passed) == 1 and not failed
    if timed_out:
        reason = "wall-clock time-out"
    elif failed:
        reason = failed[0]
    elif not passed:
        errors = [l.strip() for l in text.splitlines() if l.startswith("%Error")]
        reason = f"no result line, {errors[0]}" if errors else f"no result line, exit code {code}"
    else:
        reason = f"exit code {code}"
    return tag, test["xfail"], ok, reason, metrics, log_path, seconds


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--list", default="dv/tests.list")
    parser.add_argument("--out", default="build/test")
    parser.add_argument("--only", default="")
    parser.add_argument("--jobs", type=int, default=os.cpu_count() or 2)
    parser.add_argument("--timeout", type=int, default=1200)
    parser.add_argument("--seeds", default="", help="seed range such as 1-50")
    parser.add_argument("--jobserver", default="",
                        help="read and write descriptors of a pool shared with other runs")
    parser.add_argument("--coverage", action="store_true",
                        help="build with line, branch and cover-point coverage")
    args = parser.parse_args()

    tests = read_list(args.list, args.only, args.seeds)
    if not tests:
        sys.exit("no tests selected")
    os.makedirs(args.out, exist_ok=True)

    # The longest builds start first, so that no core idles at the end of the run.
    configs = sorted({t["config"] for t in tests}, key=lambda c: (-BUILD_COST.get(c, 0), c))
    pool = JobPool(args.jobs, args.jobserver)
    lines = []
    failures = 0

    # Timing lines are written as they come, so that a long run can be read before it ends.
    timing_file = open(os.path.join(args.out, "timing.txt"), "w")

    def timing_line(text):
        timing_file.write(text + "\n")
        timing_file.flush()

    def report(tag, xfail, ok, reason, metrics, log_path, seconds):
        nonlocal failures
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
        timing_line(f"run   {tag:40} {seconds:7.1f} s wall")
        for metric in metrics:
            lines.append(f"{metric} [{tag}]")
            print(f"  {metric}", flush=True)

    # BUILD AND RUN
    # One thread per build and per test, each waiting for a token of the pool. A configuration's
    # tests start as soon as its own binary is built.
    start = time.monotonic()
    results = queue.Queue()

    def spawn(kind, function, *arguments):
        def body():
            try:
                results.put((kind, function(*arguments)))
            except Exception as error:  # reported, never lost
                tag = arguments[0] if kind == "build" else "/".join(
                    str(arguments[0][k]) for k in ("config", "name", "seed"))
                results.put(("error", f"{tag}: runner error {error!r}"))
        threading.Thread(target=body, daemon=True).start()

    for config in configs:
        spawn("build", build, config, args.out, pool, args.coverage)
    pending = len(configs)
    while pending:
        kind, result = results.get()
        pending -= 1
        if kind == "error":
            failures += 1
            print(f"ERROR {result}", flush=True)
            lines.append(f"ERROR {result}")
        elif kind == "run":
            report(*result)
        else:
            config, ok, verilate, cpu, seconds = result
            print(f"BUILD {'ok    ' if ok else 'FAILED'} {config}", flush=True)
            timing_line(f"build {config:12} {seconds:7.1f} s wall {cpu:7.1f} s cpu "
                        f"(verilator {verilate:.1f} s cpu)")
            selected = [t for t in tests if t["config"] == config]
            if not ok:
                for test in selected:
                    failures += 1
                    line = f"FAIL  {config}/{test['name']}/{test['seed']}: build failed"
                    print(line, flush=True)
                    lines.append(line)
                continue
            for test in selected:
                spawn("run", run, test, args.out, args.timeout, pool)
            pending += len(selected)
    for entry in TILE_LIBS.values():
        if "folder" in entry:
            prune(entry["folder"])
    timing_line(f"total {time.monotonic() - start:.1f} s wall with {args.jobs} jobs")
    timing_file.close()

    with open(os.path.join(args.out, "summary.txt"), "w") as handle:
        handle.write("\n".join(lines) + "\n")
    print(f"{len(tests)} tests, {failures} unexpected failures")
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
