#!/usr/bin/env python3
"""Coverage figures per RTL file"""

import argparse
import collections
import csv
import re
import sys
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
ARM_COMMENTS = {"if", "else", "elsif", "case"}
COVER_FILE = "rtl/chk/mfrb_cover.sv"


class SetupError(Exception):
    pass


def read_points(data_path):
    """Sum the counts of each point over its instances."""
    points = collections.Counter()
    with open(data_path, encoding="utf-8") as handle:
        for line in handle:
            if not line.startswith("C '"):
                continue
            key, count = line[3:].rsplit("' ", 1)
            fields = dict(item.split("\x02", 1) for item in key.split("\x01") if "\x02" in item)
            path = fields.get("f", "")
            if path.startswith(str(ROOT) + "/"):
                path = path[len(str(ROOT)) + 1:]
            point = (path, int(fields.get("l", 0)), int(fields.get("n", 0)), fields.get("t", ""),
                     fields.get("o", ""), fields.get("S", ""))
            points[point] += int(count)
    return points


def span_lines(line, span):
    """Source lines that one point stands for."""
    lines = {line}
    for part in filter(None, span.split(",")):
        low, _, high = part.partition("-")
        lines.update(range(int(low), int(high or low) + 1))
    return lines


def rtl_files(lists):
    """RTL sources named by the file lists, without packages and checkers."""
    files = []
    for list_path in lists:
        for entry in (ROOT / list_path).read_text(encoding="utf-8").split():
            if entry.startswith(("#", "//")) or not entry.endswith(".sv"):
                continue
            if entry.startswith("rtl/chk/") or entry.endswith("_pkg.sv") or entry in files:
                continue
            files.append(entry)
    return files


def find_line(lines, text, start, where):
    found = [index for index in range(start, len(lines) + 1) if text in lines[index - 1]]
    if not found or (start == 1 and len(found) > 1):
        raise SetupError(f"{where}: '{text}' is on {len(found)} lines, not one")
    return found[0]


def read_exclusions(path):
    """Each row names a file, a text on one of its lines or 'first .. last' for a block, and a reason."""
    exclusions = collections.defaultdict(dict)
    for number, row in enumerate(Path(path).read_text(encoding="utf-8").splitlines(), 1):
        if not row.strip() or row.lstrip().startswith("#"):
            continue
        parts = [part.strip() for part in row.split("|")]
        where = f"{path}:{number}"
        if len(parts) != 3 or not all(parts):
            raise SetupError(f"{where}: expected 'file | text | reason'")
        file_name, text, reason = parts
        source = ROOT / file_name
        if not source.exists():
            raise SetupError(f"{where}: {file_name} does not exist")
        lines = source.read_text(encoding="utf-8").splitlines()

        # A block runs from its first text to the next line with its last text
        first_text, _, last_text = (part.strip() for part in text.partition(" .. "))
        first = find_line(lines, first_text, 1, where)
        last = find_line(lines, last_text, first, where) if last_text else first
        for line in range(first, last + 1):
            exclusions[file_name][line] = reason
    return exclusions


def cover_label(path, line, cache):
    """Label of a cover property, on its own line or the line above."""
    if path not in cache:
        source = ROOT / path
        cache[path] = source.read_text(encoding="utf-8").splitlines() if source.exists() else []
    lines = cache[path]
    for index in (line - 1, line - 2):
        if 0 <= index < len(lines):
            match = re.match(r"\s*(\w+)\s*:(?!:)", lines[index])
            if match:
                return match.group(1)
    return f"line {line}"


def percent(hit, total):
    return 100.0 * hit / total if total else 100.0


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("data", help="merged coverage data from verilator_coverage --write")
    parser.add_argument("--lists", default="rtl/small.f", help="comma-separated file lists of the counted RTL")
    parser.add_argument("--exclude", default="dv/cov/exclude.txt")
    parser.add_argument("--target", type=float, default=90.0)
    parser.add_argument("--csv", help="write the table here as well")
    args = parser.parse_args()

    # Load the data, the files and the exclusions
    try:
        points = read_points(args.data)
        files = rtl_files(args.lists.split(","))
        exclusions = read_exclusions(ROOT / args.exclude)
    except (OSError, ValueError, SetupError) as error:
        print(f"report: {error}")
        return 2

    # Sort the points of the counted files into lines and branch arms
    line_points = collections.defaultdict(lambda: collections.defaultdict(list))
    arms = collections.defaultdict(list)
    excluded = collections.Counter()
    for (path, line, _column, kind, comment, span), count in points.items():
        if path not in files:
            continue
        if line in exclusions.get(path, {}):
            excluded[path] += 1
            continue
        if kind in ("line", "branch"):
            for covered in span_lines(line, span):
                line_points[path][covered].append(count)
        if kind == "branch" or (kind == "line" and comment in ARM_COMMENTS):
            arms[path].append(count)

    # Tabulate every file against the target
    rows = []
    for path in files:
        lines = line_points.get(path, {})
        line_total = len(lines)
        line_hit = sum(1 for counts in lines.values() if min(counts) > 0)
        arm_total = len(arms.get(path, []))
        arm_hit = sum(1 for count in arms.get(path, []) if count > 0)
        if line_total == 0:
            verdict = "no points"
        elif percent(line_hit, line_total) < args.target or percent(arm_hit, arm_total) < args.target:
            verdict = "miss"
        else:
            verdict = "pass"
        rows.append((path, line_hit, line_total, arm_hit, arm_total, excluded[path], verdict))

    print(f"{'file':34} {'lines':>15} {'branches':>15} {'excl':>5}  result")
    for path, line_hit, line_total, arm_hit, arm_total, skipped, verdict in rows:
        branch_text = f"{arm_hit}/{arm_total} {percent(arm_hit, arm_total):5.1f}%" if arm_total else "-"
        print(f"{path[4:]:34} {line_hit:>6}/{line_total:<5} {percent(line_hit, line_total):5.1f}% "
              f"{branch_text:>15} {skipped:>5}  {verdict}")
    total_lines = sum(row[2] for row in rows)
    total_line_hit = sum(row[1] for row in rows)
    total_arms = sum(row[4] for row in rows)
    total_arm_hit = sum(row[3] for row in rows)
    print(f"{'all files':34} {total_line_hit:>6}/{total_lines:<5} {percent(total_line_hit, total_lines):5.1f}% "
          f"{total_arm_hit:>6}/{total_arms:<5} {percent(total_arm_hit, total_arms):5.1f}%")

    # List the cover properties, the test plan's first
    labels = {}
    covers = collections.Counter()
    for (path, line, _column, kind, _comment, _span), count in points.items():
        if kind == "user" and path.startswith("rtl/chk/"):
            covers[(path, line)] += count
    missed_plan = []
    print("\ncover points of the test plan")
    for (path, line), count in sorted(covers.items()):
        if path != COVER_FILE:
            continue
        name = cover_label(path, line, labels)
        print(f"  {name:32} {count:>10}")
        if count == 0:
            missed_plan.append(name)
    print("\ncover points of the unit checkers")
    for (path, line), count in sorted(covers.items()):
        if path != COVER_FILE:
            print(f"  {Path(path).stem:22} {cover_label(path, line, labels):32} {count:>10}")

    if args.csv:
        with open(args.csv, "w", newline="", encoding="utf-8") as handle:
            writer = csv.writer(handle)
            writer.writerow(["file", "lines_hit", "lines", "branches_hit", "branches", "excluded_points", "result"])
            writer.writerows(rows)

    # Judge the run
    failed = [row[0] for row in rows if row[6] == "miss"]
    plan_points = sum(1 for (path, _line) in covers if path == COVER_FILE)
    if plan_points == 0:
        print(f"FAIL coverage: no cover point of {COVER_FILE} in the data")
        return 1
    empty = sum(1 for row in rows if row[6] == "no points")
    print(f"\n{len(rows) - len(failed) - empty} files pass, {len(failed)} miss {args.target:.0f} % of lines or branches, "
          f"{empty} have no points; {plan_points - len(missed_plan)} of {plan_points} test plan cover points hit")
    if failed or missed_plan:
        for path in failed:
            print(f"  below target: {path}")
        for name in missed_plan:
            print(f"  never hit: {name}")
        print("FAIL coverage")
        return 1
    print("PASS coverage")
    return 0


if __name__ == "__main__":
    sys.exit(main())
