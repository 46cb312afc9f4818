#!/usr/bin/env python3
"""Score a survey run in parts as one survey."""

import argparse
import csv
import math
import sys

def part_stem(stem, part, parts):
    return stem if parts == 1 else f"{stem}_part{part}of{parts}"


def read_table(path):
    with open(path, newline="") as handle:
        return list(csv.DictReader(handle))


def read_header(path):
    with open(path, newline="") as handle:
        return next(csv.reader(handle))


def trial_of_sweep(sweep, delays):
    if sweep < delays:
        trial = sweep
    elif sweep < 2 * delays:
        trial = (sweep + delays) / 2
    else:
        trial = (sweep + 4 * delays) / 4
    return min(math.floor(trial + 0.5), 2 * delays - 1)


def quantile(values, q):
    if not values:
        return math.nan
    values = sorted(values)
    at = q * (len(values) - 1)
    low = math.floor(at)
    high = min(len(values) - 1, low + 1)
    return values[low] + (values[high] - values[low]) * (at - low)


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("stem", help="stem of the parts, as in STEM_partKofN_result.csv")
    parser.add_argument("--parts", type=int, required=True)
    parser.add_argument("--first", type=int, default=0,
                        help="score only parts 0 to FIRST-1, a share of the survey")
    parser.add_argument("--delays", type=int, default=2048)
    parser.add_argument("--fraction", type=float, default=0.8)
    parser.add_argument("--target", type=float, default=0.95)
    args = parser.parse_args()

    # Gather the parts under one numbering, part after part
    used = args.first if 0 < args.first < args.parts else args.parts
    if used < args.parts:
        print(f"merge_survey: parts 0 to {used - 1} of {args.parts} only, not the whole survey")
    pulses = []
    try:
        stages = read_header(part_stem(args.stem, 0, args.parts) + "_budget.csv")[3:]
    except (OSError, StopIteration) as error:
        print(f"merge_survey: cannot read the budget header of part 0: {error!r}")
        print("FAIL merge_survey (missing part)")
        return 2
    for part in range(used):
        stem = part_stem(args.stem, part, args.parts)
        try:
            results = read_table(stem + "_result.csv")
            budget = {int(row["pulse"]): row for row in read_table(stem + "_budget.csv")}
        except OSError as error:
            print(f"merge_survey: cannot read part {part}: {error}")
            print("FAIL merge_survey (missing part)")
            return 2
        if not results or len(budget) != len(results):
            print(f"merge_survey: part {part} has {len(results)} results and {len(budget)} budget lines")
            print("FAIL merge_survey (incomplete part)")
            return 2
        for row in results:
            row["part"] = part
            row["local"] = row["pulse"]
            row["pulse"] = len(pulses)
            row["pass"] = int(budget[int(row["local"])]["pass"])
            row["stages"] = [float(budget[int(row["local"])][name]) for name in stages]
            pulses.append(row)
        print(f"merge_survey: part {part}: {len(results)} pulses")

    # Write the merged table, which compare_scale.py reads like a single run's
    if args.parts > 1:
        header = read_header(part_stem(args.stem, 0, args.parts) + "_result.csv")
        columns = ["pulse", "part", "local"] + [name for name in header if name != "pulse"]
        with open(args.stem + "_result.csv", "w", newline="") as handle:
            writer = csv.DictWriter(handle, fieldnames=columns, extrasaction="ignore")
            writer.writeheader()
            writer.writerows(pulses)
        print(f"merge_survey: merged table in {args.stem}_result.csv")

    # Score at 80 % and 70 % of the ideal, in total and by pass
    def ratio(row):
        return float(row["ratio"])

    total = len(pulses)
    good = sum(ratio(p) >= args.fraction for p in pulses)
    fair = sum(ratio(p) >= 0.7 for p in pulses)
    print(f"{'pass':>4} {'pulses':>6} {'at 80%':>7} {'at 70%':>7} {'median':>7}")
    for number in range(3):
        group = [p for p in pulses if p["pass"] == number]
        at80 = sum(ratio(p) >= args.fraction for p in group)
        at70 = sum(ratio(p) >= 0.7 for p in group)
        median = quantile([ratio(p) for p in group], 0.5)
        print(f"{number:>4} {len(group):>6} {at80:>7} {at70:>7} {median:7.3f}")

    # List the misses, on the console and in a table
    misses = [p for p in pulses if ratio(p) < args.fraction]
    print(f"merge_survey: misses ({len(misses)}):")
    print(f"  {'part':>4} {'pulse':>5} {'beam':>4} {'pass':>4} {'trial':>5} {'width':>5} {'ideal':>7} "
          f"{'reported':>8} {'ratio':>6} {'found at':>8}")
    miss_path = args.stem + "_misses.csv"
    with open(miss_path, "w", newline="") as handle:
        writer = csv.writer(handle)
        writer.writerow(["part", "pulse", "beam", "pass", "trial", "width", "ideal", "reported", "ratio",
                         "found_trial"])
        for p in misses:
            trial = trial_of_sweep(float(p["sweep"]), args.delays)
            print(f"  {p['part']:>4} {p['local']:>5} {p['beam']:>4} {p['pass']:>4} {trial:>5} {p['width']:>5} "
                  f"{float(p['ideal']):7.2f} {float(p['reported']):8.2f} {ratio(p):6.3f} {p['trial']:>8}")
            writer.writerow([p["part"], p["local"], p["beam"], p["pass"], trial, p["width"],
                             f"{float(p['ideal']):.2f}", f"{float(p['reported']):.2f}", f"{ratio(p):.3f}",
                             p["trial"]])
    print(f"merge_survey: misses in {miss_path}")

    # Loss budget, skipping pulses whose rings never completed
    print("merge_survey: loss budget, S/N after each stage over the ideal (median, 5th percentile):")
    print(f"{'stage':<12} {'pass':>4} {'pulses':>6} {'median':>7} {'5th pct':>7}")
    for stage, name in enumerate(name.replace("_", " ") for name in stages):
        for number in range(3):
            values = [p["stages"][stage] / float(p["ideal"]) for p in pulses
                      if p["pass"] == number and not math.isnan(p["stages"][0])
                      and not math.isnan(p["stages"][stage])]
            print(f"{name:<12} {number:>4} {len(values):>6} {quantile(values, 0.5):7.3f} "
                  f"{quantile(values, 0.05):7.3f}")

    share = good / max(1, total)
    print(f"merge_survey: {good} of {total} pulses at 80% of the ideal S/N or above "
          f"({100 * share:.1f}%, target {100 * args.target:.0f}%), {fair} at 70% "
          f"({100 * fair / max(1, total):.1f}%)")

    # Score against the matched filter of the smeared pulse, where the parts have it
    if all("matched_ratio" in p for p in pulses):
        matched = sum(float(p["matched_ratio"]) >= args.fraction for p in pulses)
        print(f"merge_survey: {matched} of {total} pulses at 80% of the matched-filter S/N or above "
              f"({100 * matched / max(1, total):.1f}%), the best boxcar of any width at the true sweep")
    else:
        print("merge_survey: no matched-filter S/N in the parts, which ran before it was scored")
    if used < args.parts:
        print(f"FAIL merge_survey (parts 0 to {used - 1} of {args.parts} only)")
        return 1
    passed = share >= args.target
    print(f"{'PASS' if passed else 'FAIL'} merge_survey")
    return 0 if passed else 1


if __name__ == "__main__":
    sys.exit(main())
