#!/usr/bin/env python3
"""Verilate a hierarchical Yosys netlist unit by unit and build the testbench around it."""

import argparse
import re
import shutil
import subprocess
import sys
from concurrent.futures import ThreadPoolExecutor
from pathlib import Path

MODULE = re.compile(r"^module (\\\S+ |\w+)\s*\(", re.M)
ESCAPED = re.compile(r"\\(\S+) ")
LIB_MAKE = ["OPT_FAST=-O1", "OPT_SLOW=-O1", "OPT_GLOBAL=-O1", "VK_GLOBAL_OBJS="]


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


def run(cmd, log, **kwargs):
    with open(log, "a") as handle:
        handle.write(" ".join(str(part) for part in cmd) + "\n")
        handle.flush()
        return subprocess.run(cmd, stdout=handle, stderr=subprocess.STDOUT, **kwargs).returncode == 0


def build_block(name, netlist_dir, lib_root, sources, flags):
    """Verilate one unit on its own as a library and return its wrapper and archive."""
    lib_dir = lib_root / name
    lib_dir.mkdir(parents=True)
    log = lib_dir / "build.log"
    verilate = (["verilator", "--cc", "--lib-create", name, "--Mdir", lib_dir, "--top-module", name,
                 "-y", netlist_dir, netlist_dir / f"{name}.v"] + flags + sources)
    make = ["make", "-C", lib_dir, "-f", f"V{name}.mk"] + LIB_MAKE + [f"lib{name}.a"]
    if not (run(verilate, log) and run(make, log)):
        return None
    return [lib_dir / f"{name}.sv", lib_dir / f"lib{name}.a"]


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
    parser.add_argument("--jobs", type=int, default=2)
    parser.add_argument("top", nargs=argparse.REMAINDER, help="-- then the top's Verilator arguments")
    args = parser.parse_args()
    top_args = args.top[1:] if args.top[:1] == ["--"] else args.top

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

    # LIBRARIES
    # Units are verilated apart so that each job holds one unit, at about 40 kB per cell.
    with ThreadPoolExecutor(args.jobs) as pool:
        results = list(pool.map(
            lambda name: build_block(name, netlist_dir, args.out / "lib", args.source, args.flag),
            blocks))
    failed = [name for name, result in zip(blocks, results) if result is None]
    if failed:
        for name in failed:
            print(f"verilate_netlist: library {name} failed, see {args.out / 'lib' / name / 'build.log'}")
        sys.exit(1)

    # TOP
    libraries = [path for result in results for path in result]
    top = (["verilator"] + top_args + args.flag + ["--Mdir", args.out / "top", "-y", netlist_dir]
           + libraries + args.source + ["--build", "-j", str(args.jobs)])
    if not run(top, args.out / "top.log"):
        sys.exit(f"verilate_netlist: the top failed, see {args.out / 'top.log'}")
    print(f"verilate_netlist: built {args.out / 'top'}")


if __name__ == "__main__":
    main()
