#!/usr/bin/env python3
"""Cells, area, slack, reset timing, DRC count and unrouted nets of each block of make pnr."""

import argparse
import re
import sys
from pathlib import Path

CORNERS = ("WC", "BC")
STAGE_LOGS = ("1_2_yosys.log", "2_1_floorplan.log", "3_3_place_gp.log", "3_5_place_dp.log",
              "4_1_cts.log", "5_1_grt.log", "5_2_route.log", "6_report.log")
REPORT_LINE = re.compile(r"^(slack (\w+) (setup|hold)|(recovery|removal) (\w+)|cells|macros|area"
                         r"|unrouted|reset pins|reset untimed|unconstrained) (-?\d+(\.\d+)?|none)$")
DRC_COUNT = re.compile(r"^\[INFO DRT-0199\]\s+Number of violations = (\d+)\.?$")


class ReportError(Exception):
    pass


def read_okr_report(path):
    if not path.is_file():
        raise ReportError(f"missing report {path}")
    values = {}
    for line in path.read_text().splitlines():
        match = REPORT_LINE.match(line.strip())
        if not match:
            raise ReportError(f"{path}: unparsed line: {line.strip()}")
        values[match.group(1)] = None if match.group(6) == "none" else float(match.group(6))
    expected = [f"slack {c} {k}" for c in CORNERS for k in ("setup", "hold")]
    expected += [f"{k} {c}" for c in CORNERS for k in ("recovery", "removal")]
    for key in expected + ["cells", "macros", "area", "unrouted", "reset pins", "reset untimed",
                           "unconstrained"]:
        if key not in values:
            raise ReportError(f"{path}: no '{key}' line")
    for key in expected[:4] + ["cells", "macros", "area", "unrouted", "reset pins",
                               "reset untimed", "unconstrained"]:
        if values[key] is None:
            raise ReportError(f"{path}: no value for '{key}'")
    return values


def read_drc_count(route_log):
    """Violations left after the last iteration of the detailed router."""
    if not route_log.is_file():
        raise ReportError(f"missing log {route_log}")
    counts = [int(m.group(1)) for m in map(DRC_COUNT.match, route_log.read_text().splitlines())
              if m]
    if not counts:
        raise ReportError(f"{route_log}: no violation count from the detailed router")
    return counts[-1]


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--work", type=Path, required=True, help="the flow's WORK_HOME")
    parser.add_argument("--variant", required=True, help="the flow's FLOW_VARIANT")
    parser.add_argument("blocks", nargs="+")
    args = parser.parse_args()

    failures = []
    header = (f"{'block':<12} {'cells':>7} {'macros':>6} {'area/um2':>9} "
              + " ".join(f"{c + ' ' + k:>10}" for c in CORNERS for k in ("setup", "hold"))
              + f" {'DRC':>5} {'unrouted':>8}")
    reset_header = (f"{'block':<12} {'reset pins':>10} {'untimed':>7} "
                    + " ".join(f"{c + ' ' + k:>12}" for c in CORNERS
                               for k in ("recovery", "removal"))
                    + f" {'unconstrained':>13}")
    reset_rows = []
    print("LAYOUT, slack in ps")
    print(header)
    for block in args.blocks:
        name = f"okr_{block}"
        logs = args.work / "logs" / "asap7" / name / args.variant
        reports = args.work / "reports" / "asap7" / name / args.variant
        try:
            missing = [stage for stage in STAGE_LOGS if not (logs / stage).is_file()]
            if missing:
                raise ReportError(f"stage logs missing: {', '.join(missing)}")
            values = read_okr_report(reports / "6_okr.rpt")
            drc = read_drc_count(logs / "5_2_route.log")
        except ReportError as error:
            print(f"{block:<12} {error}")
            failures.append(f"{block}: {error}")
            continue
        slacks = [values[f"slack {c} {k}"] for c in CORNERS for k in ("setup", "hold")]
        print(f"{block:<12} {int(values['cells']):>7} {int(values['macros']):>6}"
              f" {values['area']:>9.0f} " + " ".join(f"{s:>10.1f}" for s in slacks)
              + f" {drc:>5} {int(values['unrouted']):>8}")
        if min(slacks) < 0:
            failures.append(f"{block}: negative slack")
        if drc:
            failures.append(f"{block}: {drc} DRC violations")
        if values["unrouted"]:
            failures.append(f"{block}: {int(values['unrouted'])} unrouted nets")

        # Every set and reset pin must be timed, from the unit's reset stage on.
        resets = [values[f"{k} {c}"] for c in CORNERS for k in ("recovery", "removal")]
        reset_rows.append(f"{block:<12} {int(values['reset pins']):>10}"
                          f" {int(values['reset untimed']):>7} "
                          + " ".join(f"{'none' if s is None else f'{s:.1f}':>12}" for s in resets)
                          + f" {int(values['unconstrained']):>13}")
        if values["reset untimed"]:
            failures.append(f"{block}: {int(values['reset untimed'])} untimed reset pins")
        if values["unconstrained"]:
            failures.append(f"{block}: {int(values['unconstrained'])} unconstrained endpoints")
        if None in resets:
            failures.append(f"{block}: no recovery or removal check")
        elif min(resets) < 0:
            failures.append(f"{block}: negative recovery or removal slack")

    print("\nRESET AND UNCONSTRAINED ENDPOINTS, slack in ps")
    print(reset_header)
    for row in reset_rows:
        print(row)

    if failures:
        print("\nFAILED")
        for failure in failures:
            print(f"  {failure}")
        return 1
    return 0


if __name__ == "__main__":
    sys.exit(main())
