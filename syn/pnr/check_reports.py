#!/usr/bin/env python3
"""Sign-off check of one routed unit from the layout flow's reports."""

import argparse
import glob
import os
import re
import sys

CORNERS = ("WC", "BC")


def find_one(flow, pattern):
    hits = sorted(glob.glob(os.path.join(flow, pattern), recursive=True))
    return hits[0] if hits else None


def parse_line(words, seen, figures, faults):
    """Check one line of signoff.rpt, raising on a short or garbled line."""
    if words[0] == "timing" and words[1] == "corner":
        corner, delay = words[2], words[3]
        worst, count, tns = words[5], int(words[7]), float(words[9])
        seen.add((corner, delay))
        kind = "setup" if delay == "max" else "hold"
        figures.append(f"{corner} {kind} worst {worst} ps, tns {tns:.2f} ps, {count} failing")
        if worst == "none":
            faults.append(f"{corner} {kind}: no constrained path found")
        elif float(worst) < 0 or count > 0:
            faults.append(f"{corner} {kind}: worst slack {worst} ps")
    elif words[0] == "constraints":
        seen.add("constraints")
        figures.append(f"constraint gaps {words[2]}")
        if int(words[2]) != 0:
            faults.append(f"{words[2]} constraint gaps (see check_setup.rpt)")
    elif words[0] == "route":
        seen.add("route")
        nets, unrouted = int(words[2]), int(words[4])
        figures.append(f"signal nets {nets}, unrouted {unrouted}")
        if nets == 0 or unrouted != 0:
            faults.append(f"{unrouted} of {nets} signal nets unrouted")
    elif words[0] == "design":
        seen.add("design")
        figures.append(f"cells {words[2]}, macros {words[4]}")
    else:
        raise ValueError("unknown line")


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--unit", required=True)
    parser.add_argument("--flow", required=True)
    args = parser.parse_args()
    faults = []
    figures = []

    # Per-corner timing, routed nets and cell count
    signoff = find_one(args.flow, "reports/**/signoff.rpt")
    if signoff is None:
        faults.append("signoff.rpt is missing")
        lines = []
    else:
        with open(signoff) as handle:
            lines = handle.read().splitlines()
    seen = set()
    for line in lines:
        words = line.split()
        if not words:
            continue
        try:
            parse_line(words, seen, figures, faults)
        except (IndexError, ValueError):
            faults.append(f"unparsed line in signoff.rpt: {line}")
    for corner in CORNERS:
        for delay in ("max", "min"):
            if (corner, delay) not in seen:
                faults.append(f"signoff.rpt has no {delay} timing at {corner}")
    for section in ("route", "design", "constraints"):
        if section not in seen:
            faults.append(f"signoff.rpt has no {section} line")

    # Violations left by the detailed router
    route_log = find_one(args.flow, "logs/**/5_2_route.log")
    if route_log is None:
        faults.append("5_2_route.log is missing")
    else:
        with open(route_log) as handle:
            text = handle.read()
        counts = re.findall(r"Number of violations\s*=\s*(\d+)", text)
        if not counts:
            faults.append("5_2_route.log has no violation count")
        else:
            figures.append(f"router violations {counts[-1]}")
            if int(counts[-1]) != 0:
                faults.append(f"{counts[-1]} router violations")
    drc_report = find_one(args.flow, "reports/**/5_route_drc.rpt")
    if drc_report is not None and os.path.getsize(drc_report) > 0:
        faults.append(f"router DRC report is not empty: {drc_report}")

    # Final layout exists
    if find_one(args.flow, "results/**/6_final.odb") is None:
        faults.append("6_final.odb is missing")

    for figure in figures:
        print(f"check: {args.unit}: {figure}")
    for fault in faults:
        print(f"check: {args.unit}: FAULT {fault}")
    return 1 if faults else 0


if __name__ == "__main__":
    sys.exit(main())
