#!/usr/bin/env python3
"""Worst synthesis slack and near-critical endpoints of each unit.

The endpoint report times the netlist as synthesized, with wires taken from the area and
without the buffers that layout adds on long and high-fanout nets, so its slacks are lower
than the layout estimate of the same run. Use it to rank units, not to sign off."""

import argparse
import re
import sys

LINE = re.compile(r"^Endpoint (\S+), slack (-?[0-9.]+), from (\S+)$")


def unit_of(name):
    if "/" not in name:
        return "(output ports)"
    parts = name.split("/")[0].split(".")[:-1]
    if not parts:
        return "(top level)"
    # Count the port array's ports, regulators and crossbar as units of their own
    if parts[0] == "u_port_array" and len(parts) > 1:
        parts = parts[1:]
    if parts[0].startswith("g_ch[") or parts[0].startswith("g_port["):
        return ".".join(parts[:3])
    return parts[0]


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("report")
    parser.add_argument("--near", type=float, default=100.0)
    args = parser.parse_args()
    worst = {}
    near = {}
    endpoints = 0
    with open(args.report) as handle:
        for line in handle:
            match = LINE.match(line.strip())
            if not match:
                continue
            endpoints += 1
            end, slack, start = match.group(1), float(match.group(2)), match.group(3)
            unit = unit_of(end)
            if unit not in worst or slack < worst[unit][0]:
                worst[unit] = (slack, start, end)
            if slack < args.near:
                near[unit] = near.get(unit, 0) + 1
    if endpoints == 0:
        print("paths: no endpoint lines in the report")
        return 1
    print(f"paths: {endpoints} endpoints, timed without layout buffering")
    print(f"paths: worst slack by unit (ps), endpoints under {args.near:.0f} ps")
    for unit, (slack, start, end) in sorted(worst.items(), key=lambda item: item[1][0]):
        print(f"{slack:10.1f} {near.get(unit, 0):7d}  {unit}  from {start} to {end}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
