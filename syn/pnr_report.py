#!/usr/bin/env python3
# ============================================================================
# pnr_report.py : layout summary per unit from the flow reports
# ============================================================================
#
# Usage: syn/pnr_report.py [--ap] <layout folder> <unit> ...
# Reads 6_pnr.rpt (written by syn/pnr/final.tcl) and 5_route_drc.rpt of each
# unit of the full build, or of the ap build with --ap, and prints one line
# per unit. A missing report, an unparsed line, a routing violation, an
# unrouted net, a negative slack, a clock without setup or hold uncertainty
# or a port without its driving cell or load fails the script.

import re
import sys
from pathlib import Path

KEYS = ["cells", "area", "setup WC", "hold WC", "setup BC", "hold BC", "unrouted",
        "uncertainty setup", "uncertainty hold", "undriven", "unloaded"]
REPORT_LINE = re.compile(r"(cells|area|unrouted|undriven|unloaded|(?:setup|hold)\s+[A-Z]+"
                         r"|uncertainty\s+(?:setup|hold))\s+(-?[0-9.]+)")
DRC_LINES = re.compile(r"^(violation type:|\s*srcs:|\s*bbox\s*=|\s*comment:|\s*$)")


def figures(reports):
    values = {}
    for line in (reports / "6_pnr.rpt").read_text().splitlines():
        match = REPORT_LINE.fullmatch(line.strip())
        key = " ".join(match.group(1).split()) if match else None
        if key is None or key in values:
            raise ValueError(f"6_pnr.rpt: unparsed line: {line!r}")
        values[key] = float(match.group(2))
    missing = [key for key in KEYS if key not in values]
    if missing:
        raise ValueError(f"6_pnr.rpt: no {', '.join(missing)}")

    drc = 0
    for line in (reports / "5_route_drc.rpt").read_text().splitlines():
        if not DRC_LINES.match(line):
            raise ValueError(f"5_route_drc.rpt: unparsed line: {line!r}")
        drc += line.startswith("violation type:")
    values["drc"] = drc
    return values


def main():
    args = sys.argv[1:]
    ap = "--ap" in args
    args = [arg for arg in args if arg != "--ap"]
    if not args:
        print("usage: pnr_report.py [--ap] <layout folder> <unit> ...", file=sys.stderr)
        return 1
    root = Path(args[0]) / "ap" if ap else Path(args[0])
    build = "ap" if ap else "full"
    units = [unit.removeprefix("dk_") for unit in args[1:]]

    print(f"{'unit':14} {'build':5} {'cells':>7} {'area um2':>9} {'WNS WC':>8} {'WHS WC':>8} "
          f"{'WNS BC':>8} {'WHS BC':>8} {'DRC':>5} {'unrouted':>8} {'unc S/H':>11} "
          f"{'undriven':>8} {'unloaded':>8}")
    failed = False
    for unit in units:
        design = f"dk_{unit}_ap" if ap else f"dk_{unit}"
        reports = root / unit / "reports" / "asap7" / design / "base"
        try:
            v = figures(reports)
        except (OSError, ValueError) as error:
            print(f"{'dk_' + unit:14} {build:5} FAIL {error}")
            failed = True
            continue
        slacks = [v["setup WC"], v["hold WC"], v["setup BC"], v["hold BC"]]
        bad = (min(slacks) < 0 or v["drc"] > 0 or v["unrouted"] > 0
               or v["uncertainty setup"] <= 0 or v["uncertainty hold"] <= 0
               or v["undriven"] > 0 or v["unloaded"] > 0)
        failed |= bad
        uncertainty = f"{v['uncertainty setup']:.0f}/{v['uncertainty hold']:.0f}"
        print(f"{'dk_' + unit:14} {build:5} {v['cells']:7.0f} {v['area']:9.1f} "
              + " ".join(f"{slack:8.1f}" for slack in slacks)
              + f" {v['drc']:5d} {v['unrouted']:8.0f} {uncertainty:>11}"
              + f" {v['undriven']:8.0f} {v['unloaded']:8.0f}" + ("  FAIL" if bad else ""))
    return 1 if failed or not units else 0


if __name__ == "__main__":
    sys.exit(main())
