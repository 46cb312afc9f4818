#!/usr/bin/env python3
"""Coverage report of the last make test COVERAGE=1"""

import argparse
import shutil
import subprocess
import sys
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]


def read_groups(path):
    """Groups of the run, each counted or skipped."""
    groups = {}
    for line in path.read_text(encoding="utf-8").splitlines():
        if line.strip():
            name, _, state = (part.strip() for part in line.partition("|"))
            groups[name] = state
    return groups


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--build", default="build/cov", help="coverage folder of the test run")
    parser.add_argument("--lists", default="rtl/small.f", help="file lists of the counted RTL")
    args = parser.parse_args()
    build = ROOT / args.build

    # Check the tools and the run
    if not shutil.which("verilator_coverage"):
        print("FAIL coverage: verilator_coverage is not on PATH")
        return 2
    listing = build / "groups.txt"
    if not listing.exists():
        print(f"FAIL coverage: {listing.relative_to(ROOT)} is missing, run make test COVERAGE=1 first")
        return 2
    groups = read_groups(listing)
    counted = sorted(name for name, state in groups.items() if state == "counted")
    print(f"coverage: {len(counted)} of {len(groups)} groups counted", flush=True)
    for name, state in sorted(groups.items()):
        if state != "counted":
            print(f"  {name}: {state}")

    # Every counted group must have left data
    missing = [name for name in counted if not list((build / "data").glob(f"{name}.*.dat"))]
    data = sorted(str(path) for path in (build / "data").glob("*.dat"))
    if not data:
        print("FAIL coverage: no test wrote coverage data")
        return 1

    # Merge and annotate
    merged = build / "merged.dat"
    subprocess.run(["verilator_coverage", "--write", str(merged), *data], cwd=ROOT, check=True,
                   stdout=subprocess.DEVNULL)
    shutil.rmtree(build / "annotate", ignore_errors=True)
    subprocess.run(["verilator_coverage", "--annotate", str(build / "annotate"), "--annotate-all",
                    "--annotate-points", "--annotate-min", "1", str(merged)], cwd=ROOT, check=True,
                   stdout=subprocess.DEVNULL)
    print(f"coverage: merged {len(data)} data files into {merged.relative_to(ROOT)}, "
          f"annotated sources in {(build / 'annotate').relative_to(ROOT)}", flush=True)

    # Judge every file and cover point
    report = subprocess.run([sys.executable, str(ROOT / "dv/cov/cov_report.py"), str(merged),
                             "--lists", args.lists, "--csv", str(build / "coverage.csv")],
                            cwd=ROOT, check=False)
    for name in missing:
        print(f"  no data: {name}, log build/tests/{name}.log")
    if missing:
        print(f"FAIL coverage: {len(missing)} counted groups left no data")
        return 1
    return report.returncode


if __name__ == "__main__":
    sys.exit(main())
