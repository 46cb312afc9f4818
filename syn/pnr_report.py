#!/usr/bin/env python3
"""Routed figures of one unit."""

import argparse
import re
import sys
from pathlib import Path

COUNT_FIELDS = ("cells", "macros", "unrouted_nets")
DRC_LINE = re.compile(r"violation type:\s*\S.*")
DRC_DETAIL = re.compile(r"\s+(srcs:|bbox|congestion information:|layer|\S).*")


def fail(message):
    print(f"pnr: FAIL, {message}")
    sys.exit(1)


def read_figures(path, corners):
    if not path.is_file():
        fail(f"no routed figures in {path}")
    figures = {}
    for number, line in enumerate(path.read_text().splitlines(), 1):
        fields = line.split()
        if len(fields) != 2:
            fail(f"{path.name} line {number} not understood: {line!r}")
        name, value = fields
        try:
            figures[name] = int(value) if name in COUNT_FIELDS else float(value)
        except ValueError:
            fail(f"{path.name} line {number} has no number: {line!r}")

    # Require every figure of every corner
    expected = list(COUNT_FIELDS) + ["area"]
    for corner in corners:
        expected += [f"setup_slack_{corner}", f"hold_slack_{corner}",
                     f"clock_insertion_early_{corner}", f"clock_insertion_late_{corner}"]
    missing = [name for name in expected if name not in figures]
    if missing:
        fail(f"{path.name} lacks {', '.join(missing)}")
    unknown = [name for name in figures if name not in expected]
    if unknown:
        fail(f"{path.name} has figures of no requested corner: {', '.join(unknown)}")
    return figures


def count_drc(path):
    if not path.is_file():
        fail(f"no router DRC report in {path}")
    count = 0
    for number, line in enumerate(path.read_text().splitlines(), 1):
        if not line.strip():
            continue
        if DRC_LINE.fullmatch(line):
            count += 1
        elif not (count and DRC_DETAIL.fullmatch(line)):
            fail(f"{path.name} line {number} not understood: {line!r}")
    return count


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("reports", type=Path, help="reports folder of the unit")
    parser.add_argument("--corners", nargs="+", required=True)
    parser.add_argument("--unit", default="-")
    args = parser.parse_args()

    # Read the reports
    print(f"pnr: reading {args.reports}")
    figures = read_figures(args.reports / "route_figures.txt", args.corners)
    drc = count_drc(args.reports / "5_route_drc.rpt")

    # Print the figures
    print(f"pnr: {args.unit} cells {figures['cells']} ({figures['macros']} macros) "
          f"area {figures['area']:.1f} um2")
    for corner in args.corners:
        print(f"pnr: {args.unit} corner {corner} worst setup slack "
              f"{figures[f'setup_slack_{corner}']:.1f} ps, worst hold slack "
              f"{figures[f'hold_slack_{corner}']:.1f} ps, reference clock arrival "
              f"{figures[f'clock_insertion_early_{corner}']:.1f} to "
              f"{figures[f'clock_insertion_late_{corner}']:.1f} ps")
    print(f"pnr: {args.unit} router DRC violations {drc}, unrouted nets "
          f"{figures['unrouted_nets']}")

    # Check the routed unit
    faults = []
    for corner in args.corners:
        for check in ("setup", "hold"):
            if figures[f"{check}_slack_{corner}"] < 0:
                faults.append(f"negative {check} slack at corner {corner}")
    if drc:
        faults.append(f"{drc} router DRC violations")
    if figures["unrouted_nets"]:
        faults.append(f"{figures['unrouted_nets']} unrouted nets")
    if faults:
        fail(", ".join(faults))
    print(f"pnr: {args.unit} PASS")


if __name__ == "__main__":
    main()
