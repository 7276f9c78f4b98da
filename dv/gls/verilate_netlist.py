#!/usr/bin/env python3
"""Verilate a hierarchical Yosys netlist unit by unit and build the testbench around it."""

import argparse
import os
import re
import shlex
import shutil
import subprocess
import sys
from pathlib import Path

MODULE = re.compile(r"^module (\\\S+ |\w+)\s*\(", re.M)
ESCAPED = re.compile(r"\\(\S+) ")
# A unit's own C++ is compiled without optimization, in a third of the time that -O1 takes and at
# some cost in simulation speed only. The run-time library is left to the top, which links it once.
LIB_MAKE = ["OPT_FAST=-O0", "OPT_SLOW=-O0", "VK_GLOBAL_OBJS="]


def plain_name(escaped):
    """okr_inbuf$okr_router.g_row[0].g_col[0].u_tile.u_inbuf -> okr_inbuf_g_row_0_g_col_0_u_tile_u_inbuf"""
    base, _, path = escaped.partition("$")
    path = path.partition(".")[2]
    if not path:
        return base
    return base + "_" + re.sub(r"[^A-Za-z0-9]+", "_", path).strip("_")


def split(netlist, out_dir):
    """Write one file per module with a plain name, and return the module's original name."""
    text = netlist.read_text()
    names = {}
    bases = {}
    for match in MODULE.finditer(text):
        name = match.group(1).strip()
        plain = plain_name(name[1:]) if name.startswith("\\") else name
        names[name] = plain
        bases[plain] = name.lstrip("\\").partition("$")[0]
    if len(set(names.values())) != len(names):
        sys.exit("verilate_netlist: two modules of the netlist map to one name")

    renamed = ESCAPED.sub(lambda m: names.get("\\" + m.group(1), m.group(0)[:-1]) + " ", text)
    out_dir.mkdir(parents=True)
    written = 0
    for body in re.findall(r"^module .*?^endmodule\n", renamed, re.M | re.S):
        name = re.match(r"module (\w+)", body).group(1)
        (out_dir / f"{name}.v").write_text(body)
        written += 1
    if written != len(names):
        sys.exit(f"verilate_netlist: {len(names)} modules declared but {written} written")
    return bases


def shell(cmd, log, append=False):
    """One recipe line of the generated makefile, with its output sent to a log."""
    line = " ".join(part if part == "$(MAKE)" else shlex.quote(str(part)).replace("$", "$$")
                    for part in cmd)
    return f"\t{line} {'>>' if append else '>'} {shlex.quote(str(log))} 2>&1\n"


def write_makefile(path, blocks, netlist_dir, lib_root, sources, flags, top_dir, top_args):
    """Write one rule for each unit library and one for the top, which links them."""
    rules = []
    libraries = []
    for name in blocks:
        lib_dir = lib_root / name
        archive = lib_dir / f"lib{name}.a"
        log = lib_root / f"{name}.log"
        verilate = (["verilator", "--cc", "--lib-create", name, "--Mdir", lib_dir, "--top-module", name,
                     "-y", netlist_dir, netlist_dir / f"{name}.v"] + flags + sources)
        compile_ = ["$(MAKE)", "-C", lib_dir, "-f", f"V{name}.mk"] + LIB_MAKE + [archive.name]
        rules.append(f"{archive}:\n" + shell(verilate, log) + shell(compile_, log, append=True))
        libraries += [lib_dir / f"{name}.sv", archive]

    top = top_args[top_args.index("--top-module") + 1]
    binary = top_dir / top_args[top_args.index("-o") + 1]
    log = top_dir.parent / "top.log"
    verilate = (["verilator"] + top_args + flags + ["--Mdir", top_dir, "-y", netlist_dir]
                + libraries + sources)
    compile_ = ["$(MAKE)", "-C", top_dir, "-f", f"V{top}.mk"]
    rules.append(f"{binary}: {' '.join(str(path) for path in libraries[1::2])}\n"
                 + shell(verilate, log) + shell(compile_, log, append=True))
    path.write_text("\n".join(rules))
    return binary


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--netlist", type=Path, required=True)
    parser.add_argument("--out", type=Path, required=True)
    parser.add_argument("--block", action="append", default=[], metavar="MODULE",
                        help="verilate every instance synthesized from MODULE as its own library")
    parser.add_argument("--source", action="append", default=[], metavar="FILE",
                        help="cell and macro models, read by every library and by the top")
    parser.add_argument("--flag", action="append", default=[], metavar="FLAG",
                        help="Verilator option for every library and the top")
    parser.add_argument("--jobs", type=int, default=2,
                        help="parallel jobs when not run under a make with its own jobserver")
    parser.add_argument("top", nargs=argparse.REMAINDER, help="-- then the top's Verilator arguments")
    args = parser.parse_args()
    top_args = args.top[1:] if args.top[:1] == ["--"] else args.top
    args.out = args.out.resolve()  # the sub-makes run from their own folders

    # SPLIT
    if args.out.exists():
        shutil.rmtree(args.out)
    netlist_dir = args.out / "netlist"
    bases = split(args.netlist, netlist_dir)
    blocks = sorted(name for name, base in bases.items() if base in args.block)
    for module in args.block:
        if module not in bases.values():
            sys.exit(f"verilate_netlist: the netlist has no instance of {module}")
    print(f"verilate_netlist: {len(bases)} modules, {len(blocks)} libraries")

    # BUILD
    # Units are verilated apart so that each job holds one unit, at about 40 kB per cell. The
    # libraries and their C++ are built by one make, which takes its jobs from the caller's
    # jobserver when there is one.
    lib_root = args.out / "lib"
    lib_root.mkdir()
    makefile = args.out / "build.mk"
    binary = write_makefile(makefile, blocks, netlist_dir, lib_root, args.source, args.flag,
                            args.out / "top", top_args)
    jobserver = "--jobserver" in os.environ.get("MAKEFLAGS", "")
    make = ["make", "-k", "-f", makefile, binary] + ([] if jobserver else ["-j", str(args.jobs)])
    if subprocess.run(make).returncode != 0:
        failed = [name for name in blocks if not (lib_root / name / f"lib{name}.a").exists()]
        for name in failed:
            print(f"verilate_netlist: library {name} failed, see {lib_root / name}.log")
        if not failed:
            print(f"verilate_netlist: the top failed, see {args.out / 'top.log'}")
        sys.exit(1)
    print(f"verilate_netlist: built {binary}")


if __name__ == "__main__":
    main()
