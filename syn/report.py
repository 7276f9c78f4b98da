#!/usr/bin/env python3

import argparse
import re
import sys
from pathlib import Path

MAX_FLOP_ARRAY_BITS = 4096
PATH_COUNT = 10
LINK_FLIT_BITS = 263  # valid, first, last, vc, poison, data
POISON_BIT = 256

COUNT_LINE = re.compile(r"^\s+(\d+)\s+(\S+)\s+(\S.*)$")
STAT_IGNORED = re.compile(
    r"^\s*(\+-+(Local|Count)|\|\s+(\+-|\|)|Chip area for|of which used for|Area for cell type)")
SLACK_LINE = re.compile(
    r"^(setup worst|setup total|hold worst|recovery worst|removal worst|block reset recovery worst"
    r"|block reset removal worst) (-?\d+(\.\d+)?|none)$")
SLACK_KEYS = ("setup worst", "setup total", "hold worst", "recovery worst", "removal worst",
              "block reset recovery worst", "block reset removal worst")
RESET_LINE = re.compile(
    r"^(reset pins|reset pins from rst_ni|reset pins untimed|block reset stages"
    r"|tile reset setup worst|tile reset hold worst) (-?\d+(\.\d+)?|none)$")
UNTIMED_LINE = re.compile(r"^untimed (\S+)$")
CHECK_HEADER = re.compile(r"^Warning: There (is|are) (\d+) (.+)\.$")
CHECK_ITEM = re.compile(r"^  \S+$")
FLOP_INSTANCE = re.compile(r"^\s*DFF\w+\s+\\?(\S+?)\$_\w+_\s+\($")
MODULE_LINE = re.compile(r"^module\s+\\?(\S+?)\s*\(")
SUMMARY_LINE = re.compile(r"^(\S+) \(\S+\)\s+(\S+) \(\S+\)\s+(-?\d+(\.\d+)?)$")


class ReportError(Exception):
    pass


def read_lines(path):
    if not path.is_file():
        raise ReportError(f"missing report {path}")
    return path.read_text().splitlines()


def parse_stat(path):
    """Cell counts by module from a Yosys stat report, up to the hierarchy summary."""
    modules = {}
    module = None
    for line in read_lines(path):
        header = re.match(r"^=== (.+) ===$", line)
        if header:
            if header.group(1) == "design hierarchy":
                break
            module = modules.setdefault(header.group(1), {"cells": None, "types": {}})
            continue
        if module is None or not line.strip() or STAT_IGNORED.match(line):
            continue
        count = COUNT_LINE.match(line)
        if not count:
            raise ReportError(f"{path}: unparsed line: {line.strip()}")
        number, name = int(count.group(1)), count.group(3).strip()
        if name == "cells":
            module["cells"] = number
        elif module["cells"] is not None and name != "submodules":
            module["types"][name] = number
    if not modules:
        raise ReportError(f"{path}: no module statistics")
    for name, module in modules.items():
        if module["cells"] is None:
            raise ReportError(f"{path}: no cell count for {name}")
    return modules


def summarize_module(module, submodules):
    """Library cells, flops and macros of one module, without its submodules."""
    types = {t: n for t, n in module["types"].items() if t not in submodules}
    flops = sum(n for t, n in types.items() if t.startswith("DFF"))
    macros = {t: n for t, n in types.items() if t.startswith("fake")}
    return sum(types.values()), flops, macros


def largest_flop_arrays(netlist):
    """Flop bits per register, with bit indices folded, by module."""
    groups = {}
    module = None
    for line in read_lines(netlist):
        header = MODULE_LINE.match(line)
        if header:
            module = header.group(1)
            continue
        if not re.match(r"^\s*DFF\w+\s", line):
            continue
        flop = FLOP_INSTANCE.match(line)
        if not flop:
            raise ReportError(f"{netlist}: unparsed flop instance: {line.strip()}")
        register = re.sub(r"(\[\d+\])+$", "", flop.group(1))
        key = f"{module}: {register}"
        groups[key] = groups.get(key, 0) + 1
    if not groups:
        raise ReportError(f"{netlist}: no flops found")
    return sorted(groups.items(), key=lambda item: -item[1])


def parse_value(text):
    return None if text == "none" else float(text)


def parse_summary(path):
    """Worst slack per group, None where the group has no path."""
    values = {}
    for line in read_lines(path):
        if not line.strip():
            continue
        match = SLACK_LINE.match(line.strip())
        if not match:
            raise ReportError(f"{path}: unparsed line: {line.strip()}")
        values[match.group(1)] = parse_value(match.group(2))
    for key in SLACK_KEYS:
        if key not in values:
            raise ReportError(f"{path}: no '{key}' line")
    if values["setup worst"] is None:
        raise ReportError(f"{path}: no setup path")
    return values


def parse_reset(path):
    """Counts of set and reset pins, the untimed ones, and the slack at the tile reset pins."""
    values = {}
    untimed = []
    for line in read_lines(path):
        if not line.strip():
            continue
        match = RESET_LINE.match(line.strip())
        if match:
            values[match.group(1)] = parse_value(match.group(2))
            continue
        match = UNTIMED_LINE.match(line.strip())
        if not match:
            raise ReportError(f"{path}: unparsed line: {line.strip()}")
        untimed.append(match.group(1))
    for key in ("reset pins", "reset pins from rst_ni", "reset pins untimed", "block reset stages"):
        if values.get(key) is None:
            raise ReportError(f"{path}: no '{key}' line")
    return values, untimed


def show(value):
    return "none" if value is None else f"{value:.1f} ps"


def parse_checks(path):
    """Warnings of check_setup as {kind: [items]}."""
    warnings = {}
    kind = None
    for line in read_lines(path):
        if not line.strip():
            continue
        header = CHECK_HEADER.match(line)
        if header:
            kind = header.group(3)
            warnings[kind] = []
        elif kind is not None and CHECK_ITEM.match(line):
            warnings[kind].append(line.strip())
        else:
            raise ReportError(f"{path}: unparsed line: {line.strip()}")
    return warnings


def tied_poison(name):
    """True for the poison bit of a tx flit, which the output ties low.

    The tile's timing model has no arc for a constant output, so the router run lists
    that bit of every port as an unconstrained endpoint."""
    bit = re.fullmatch(r"tx_flit_o\[(\d+)\]", name)
    return bit is not None and int(bit.group(1)) % LINK_FLIT_BITS == POISON_BIT


def fold(name):
    """One name for every bit of a bus and every tile of the array."""
    name = re.sub(r"\$_\w+_(?=/|$)", "", name)
    return re.sub(r"\[\d+\]", "[*]", name)


def distinct_paths(path):
    """Worst path of each class from an OpenSTA summary report, worst first."""
    seen = {}
    for line in read_lines(path):
        if not line.strip() or line.startswith("Startpoint") or set(line.strip()) == {"-"}:
            continue
        match = SUMMARY_LINE.match(line)
        if not match:
            raise ReportError(f"{path}: unparsed line: {line.strip()}")
        start, end, slack = match.group(1), match.group(2), float(match.group(3))
        key = (fold(start), fold(end))
        if key not in seen or slack < seen[key]:
            seen[key] = slack
    if not seen:
        raise ReportError(f"{path}: no paths")
    return sorted(seen.items(), key=lambda item: item[1])


def print_paths(title, paths):
    print(f"\n{title}")
    print(f"  {'slack/ps':>9}  start -> end (bit and tile indices folded)")
    for (start, end), slack in paths[:PATH_COUNT]:
        print(f"  {slack:9.1f}  {start} -> {end}")


def main():
    parser = argparse.ArgumentParser(
        description="Cells, RAM mapping, slack, reset timing and worst paths of make synth.")
    parser.add_argument("--tile-stat", type=Path, required=True)
    parser.add_argument("--tile-netlist", type=Path, required=True)
    parser.add_argument("--glue-stat", type=Path, required=True)
    parser.add_argument("--glue-netlist", type=Path, required=True)
    parser.add_argument("--sta-dir", type=Path, required=True)
    parser.add_argument("--tiles", type=int, default=64)
    args = parser.parse_args()
    failures = []

    # CELLS PER UNIT
    tile = parse_stat(args.tile_stat)
    if "okr_tile" not in tile:
        raise ReportError(f"{args.tile_stat}: no okr_tile module")
    units = sorted(name for name in tile if name != "okr_tile")
    if not units:
        failures.append("the tile's units were flattened, so no cells per unit")
    print("CELLS PER UNIT (tile synthesized with its units kept as modules)")
    print(f"  {'unit':<16} {'cells':>8} {'flops':>7}  macros")
    tile_cells = 0
    tile_macros = {}
    for name in units + ["okr_tile"]:
        cells, flops, macros = summarize_module(tile[name], set(units))
        tile_cells += cells
        for macro, count in macros.items():
            tile_macros[macro] = tile_macros.get(macro, 0) + count
        label = name.split("$")[0].removeprefix("okr_") if name != "okr_tile" else "tile glue"
        listed = ", ".join(f"{n} {m}" for m, n in sorted(macros.items())) or "-"
        print(f"  {label:<16} {cells:>8} {flops:>7}  {listed}")
    print(f"  {'tile total':<16} {tile_cells:>8}")
    if not tile_macros:
        failures.append("no RAM macro in the tile")

    glue = parse_stat(args.glue_stat)
    if "okr_router" not in glue:
        raise ReportError(f"{args.glue_stat}: no okr_router module")
    glue_tiles = glue["okr_router"]["types"].get("okr_tile")
    if glue_tiles != args.tiles:
        failures.append(f"glue instantiates {glue_tiles} tiles, not {args.tiles}")
    glue_cells, _, _ = summarize_module(glue["okr_router"], {"okr_tile"})
    print(f"  {'router glue':<16} {glue_cells:>8}")
    print(f"  {'router total':<16} {glue_cells + args.tiles * tile_cells:>8}"
          f"  ({args.tiles} tiles)")

    # RAM MAPPING
    print("\nLARGEST FLOP ARRAYS (bits)")
    for netlist in (args.tile_netlist, args.glue_netlist):
        arrays = largest_flop_arrays(netlist)
        for name, bits in arrays[:3]:
            print(f"  {bits:6}  {name}")
        for name, bits in arrays:
            if bits > MAX_FLOP_ARRAY_BITS:
                failures.append(f"{name} holds {bits} bits in flops")

    # SLACK
    for mode in ("tile", "router"):
        slack = parse_summary(args.sta_dir / f"sta_{mode}.summary.rpt")
        print(f"\nSLACK, {mode}: setup worst {slack['setup worst']:.1f} ps,"
              f" total {slack['setup total']:.1f} ps, hold worst {show(slack['hold worst'])}")
        if slack["setup worst"] < 0:
            failures.append(f"{mode}: negative setup slack")
        warnings = parse_checks(args.sta_dir / f"sta_{mode}.check.rpt")
        for kind, items in warnings.items():
            buses = sorted({fold(item) for item in items})
            print(f"  check_setup: {len(items)} {kind}: {', '.join(buses[:6])}")
            if kind == "unconstrained endpoints":
                items = [item for item in items if not tied_poison(item)]
            if items:
                failures.append(f"{mode}: {len(items)} {kind}")

        # Every segment between two reset stages is judged here, and the tree behind each
        # unit's own stage by make pnr.
        reset, untimed = parse_reset(args.sta_dir / f"sta_{mode}.reset.rpt")
        print(f"  reset: {int(reset['reset pins'])} set and reset pins,"
              f" {int(reset['reset pins untimed'])} untimed,"
              f" {int(reset['reset pins from rst_ni'])} from the asynchronous rst_ni;"
              f" recovery worst {show(slack['recovery worst'])},"
              f" removal worst {show(slack['removal worst'])}")
        print(f"  reset trees behind {int(reset['block reset stages'])} unit stages, unbuffered,"
              f" judged by make pnr: recovery worst {show(slack['block reset recovery worst'])},"
              f" removal worst {show(slack['block reset removal worst'])}")
        if reset["reset pins untimed"]:
            listed = ", ".join(sorted({fold(name) for name in untimed})[:6])
            failures.append(f"{mode}: {int(reset['reset pins untimed'])} untimed reset pins"
                            f" ({listed})")
        for check in ("recovery", "removal"):
            if slack[f"{check} worst"] is None:
                failures.append(f"{mode}: no {check} check between reset stages")
            elif slack[f"{check} worst"] < 0:
                failures.append(f"{mode}: negative {check} slack")
        if mode == "router":
            setup, hold = reset.get("tile reset setup worst"), reset.get("tile reset hold worst")
            print(f"  tile reset pins: recovery worst {show(setup)}, removal worst {show(hold)}"
                  f" (setup and hold of the tile model)")
            if setup is None or hold is None:
                failures.append("router: the tile reset pins are not timed")
            elif min(setup, hold) < 0:
                failures.append("router: negative slack at the tile reset pins")

    # WORST PATHS
    print_paths("WORST PATHS, tile", distinct_paths(args.sta_dir / "sta_tile.paths.txt"))
    print_paths("WORST PATHS, router", distinct_paths(args.sta_dir / "sta_router.paths.txt"))
    print_paths("WORST PATHS BETWEEN TILES, router",
                distinct_paths(args.sta_dir / "sta_router.inter.txt"))

    if failures:
        print("\nFAILED")
        for failure in failures:
            print(f"  {failure}")
        return 1
    return 0


if __name__ == "__main__":
    try:
        sys.exit(main())
    except ReportError as error:
        print(f"report: {error}", file=sys.stderr)
        sys.exit(2)
