#!/usr/bin/env python3
"""Check a routed block against the sign-off limits of make pnr."""

import argparse
import os
import re
import sys

FIGURES = ["unrouted_nets", "setup_WC", "hold_WC", "setup_BC", "hold_BC",
           "cells", "macros", "area_um2"]
LINE = re.compile(r"^pnr (\w+) (-?[0-9.]+|INF|-INF)$")
ROUTER_COUNT = re.compile(r"\[INFO DRT-0199\]\s+Number of violations = (\d+)\.")


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--reports", required=True, help="flow reports folder of the design")
    parser.add_argument("--log", required=True, help="log of syn/pnr_report.tcl")
    parser.add_argument("--route-log", required=True, help="log of detailed routing")
    args = parser.parse_args()
    problems = []

    # Router DRC
    drc_path = os.path.join(args.reports, "5_route_drc.rpt")
    if not os.path.isfile(drc_path):
        problems.append(f"no router DRC report {drc_path}")
        drc = None
    else:
        with open(drc_path) as handle:
            drc = sum(1 for line in handle if line.lstrip().startswith("violation type:"))

    # The report is empty when the router ends clean, so its count is held
    # against the router's own last count to catch a changed report format.
    router_drc = None
    if not os.path.isfile(args.route_log):
        problems.append(f"no routing log {args.route_log}")
    else:
        with open(args.route_log) as handle:
            for line in handle:
                match = ROUTER_COUNT.search(line)
                if match:
                    router_drc = int(match.group(1))
        if router_drc is None:
            problems.append(f"no violation count in {args.route_log}")
        elif drc is not None and drc != router_drc:
            problems.append(f"router DRC report has {drc} violations, routing log {router_drc}")

    # Figures of the report script
    figures = {}
    if not os.path.isfile(args.log):
        problems.append(f"no report log {args.log}")
    else:
        with open(args.log) as handle:
            for line in handle:
                line = line.strip()
                if not line.startswith("pnr "):
                    continue
                match = LINE.match(line)
                if not match:
                    problems.append(f"unparsed line: {line}")
                    continue
                figures[match.group(1)] = float(match.group(2).replace("INF", "inf"))
    for name in FIGURES:
        if name not in figures:
            problems.append(f"figure {name} missing from {args.log}")

    if drc is not None:
        print(f"router DRC violations  {drc}")
        if drc:
            problems.append(f"{drc} router DRC violations")
    for name in FIGURES:
        if name in figures:
            print(f"{name:22} {figures[name]:g}")
    if figures.get("unrouted_nets", 0):
        problems.append(f"{figures['unrouted_nets']:g} unrouted nets")
    for name in ["setup_WC", "hold_WC", "setup_BC", "hold_BC"]:
        value = figures.get(name, 0)
        if value in (float("inf"), float("-inf")):
            problems.append(f"no timed path for {name}")
        elif value < 0:
            problems.append(f"negative slack {name} {value:g} ps")

    for problem in problems:
        print(f"FAIL  {problem}")
    if problems:
        return 1
    print("PASS  pnr")
    return 0


if __name__ == "__main__":
    sys.exit(main())
