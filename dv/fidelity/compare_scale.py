#!/usr/bin/env python3
"""Row scale at each pulse's row with the pulses against the same noise without them."""

import argparse
import csv
import sys


def read(path):
    with open(path, newline="") as handle:
        return {int(row["pulse"]): row for row in csv.DictReader(handle)}


def pass_of(sweep, delays):
    if sweep < delays:
        return 0
    return 1 if sweep < 2 * delays else 2


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("with_pulses", help="result table of the run with pulses")
    parser.add_argument("without", help="result table of the same run with --gain=0")
    parser.add_argument("--delays", type=int, default=2048)
    parser.add_argument("--limit", type=float, default=0.03)
    args = parser.parse_args()

    loud = read(args.with_pulses)
    quiet = read(args.without)
    if loud.keys() != quiet.keys():
        print("compare_scale: the tables hold different pulses")
        return 2

    # Ratio of the scales, pass by pass
    ratios = {0: [], 1: [], 2: []}
    for pulse, row in loud.items():
        base = int(quiet[pulse]["row_scale"])
        if base <= 0:
            print(f"compare_scale: pulse {pulse} has no scale without pulses")
            return 2
        ratios[pass_of(float(row["sweep"]), args.delays)].append(int(row["row_scale"]) / base)

    print(f"{'pass':>4} {'pulses':>6} {'median':>7} {'lowest':>7} {'highest':>7} {'outside':>7}")
    outside = 0
    for number, values in ratios.items():
        if not values:
            print(f"{number:>4} {0:>6}")
            continue
        values.sort()
        far = sum(abs(v - 1.0) > args.limit for v in values)
        outside += far
        median = values[len(values) // 2]
        print(f"{number:>4} {len(values):>6} {median:7.3f} {values[0]:7.3f} {values[-1]:7.3f} {far:>7}")
    limit = 100 * args.limit
    print(f"compare_scale: {outside} pulses with the scale more than {limit:.0f} % from its noise value")
    print(f"{'PASS' if outside == 0 else 'FAIL'} compare_scale")
    return 0 if outside == 0 else 1


if __name__ == "__main__":
    sys.exit(main())
