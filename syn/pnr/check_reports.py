#!/usr/bin/env python3
"""Sign-off check of one routed unit from the layout flow's reports."""

import argparse
import glob
import os
import re
import sys

CORNERS = ("WC", "BC")
CROSSINGS = (("pclk", "clk"), ("clk", "pclk"))


def find_one(flow, pattern):
    hits = sorted(glob.glob(os.path.join(flow, pattern), recursive=True))
    return hits[0] if hits else None


def parse_line(words, seen, figures, faults, crossing):
    """Check one line of signoff.rpt, raising on a short or garbled line."""
    if words[0] == "crossing" and words[1] == "clocks":
        seen.add("crossing")
        crossing["clocks"] = int(words[2])
    elif words[0] == "crossing" and words[1] == "corner":
        corner, start, end, delay = words[2], words[4], words[6], words[7]
        if words[3] != "from" or words[5] != "to" or words[8] != "worst_slack":
            raise ValueError("garbled crossing line")
        worst, count = words[9], int(words[11])
        crossing[(corner, start, end, delay)] = (worst, count)
    elif words[0] == "timing" and words[1] == "corner":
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


def check_crossing(clocks, crossing, figures, faults):
    """Check the payload paths between the core and APB clocks."""
    if "clocks" not in crossing:
        return
    if crossing["clocks"] != len(clocks):
        faults.append(f"signoff.rpt times {crossing['clocks']} of the unit's {len(clocks)} clocks")
    if len(clocks) < 2:
        return
    for start, end in CROSSINGS:
        counts = set()
        worst_figures = []
        for corner in CORNERS:
            for delay in ("max", "min"):
                kind = "setup" if delay == "max" else "hold"
                key = (corner, start, end, delay)
                if key not in crossing:
                    faults.append(f"signoff.rpt has no {kind} of the paths from {start} to {end} at {corner}")
                    continue
                worst, count = crossing[key]
                counts.add(count)
                worst_figures.append(f"{corner} {kind} worst {worst} ps")
                if count == 0 or worst == "none":
                    faults.append(f"no timed path from {start} to {end} for {kind} at {corner}")
                elif float(worst) < 0:
                    faults.append(f"paths from {start} to {end}: {corner} {kind} worst slack {worst} ps")
        if len(counts) > 1:
            faults.append(f"paths from {start} to {end} end at {sorted(counts)} endpoints by corner and check")
        ends = "/".join(str(count) for count in sorted(counts))
        figures.append(f"crossing {start} to {end}: {ends} endpoints, " + ", ".join(worst_figures))


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--unit", required=True)
    parser.add_argument("--clocks", required=True, help="the unit's clocks, parted by commas")
    parser.add_argument("--flow", required=True)
    args = parser.parse_args()
    clocks = [clock for clock in args.clocks.split(",") if clock]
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
    crossing = {}
    for line in lines:
        words = line.split()
        if not words:
            continue
        try:
            parse_line(words, seen, figures, faults, crossing)
        except (IndexError, ValueError):
            faults.append(f"unparsed line in signoff.rpt: {line}")
    for corner in CORNERS:
        for delay in ("max", "min"):
            if (corner, delay) not in seen:
                faults.append(f"signoff.rpt has no {delay} timing at {corner}")
    for section in ("route", "design", "constraints", "crossing"):
        if section not in seen:
            faults.append(f"signoff.rpt has no {section} line")
    check_crossing(clocks, crossing, figures, faults)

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
