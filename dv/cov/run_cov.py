#!/usr/bin/env python3
"""Coverage run"""

import argparse
import concurrent.futures
import os
import shutil
import subprocess
import sys
import time
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
TEST_LISTS = ("dv/tests/tests.list", "dv/unit/mutkill/tests.list")
BENCH_DIRS = {
    "TOP_VERIF_DIR": "top",
    "MM_VERIF_DIR": "mm",
    "FDMT_VERIF_DIR": "fdmt",
    "BE_VERIF_DIR": "be",
    "MUTKILL_VERIF_DIR": "mutkill",
}


def read_groups():
    """Commands of every test group, by name."""
    groups = {}
    for list_path in TEST_LISTS:
        for line in (ROOT / list_path).read_text(encoding="utf-8").splitlines():
            if not line.strip() or line.startswith("#"):
                continue
            name, _issue, command = (part.strip() for part in line.split("|", 2))
            groups[name] = command
    return groups


def read_subset(path):
    names = []
    for line in Path(path).read_text(encoding="utf-8").splitlines():
        line = line.split("#", 1)[0].strip()
        if line:
            names.append(line)
    return names


def bench_of(command):
    """The runner script, which builds its testbench once for all its tests."""
    for word in command.split():
        if word.endswith((".sh", ".py")):
            return word
    return command


def run_test(name, command, env, build, limit):
    log_path = build / "logs" / f"{name}.log"
    data_path = build / "data" / f"{name}.dat"
    test_env = dict(env, MFRB_COV_FILE=str(data_path))
    start = time.monotonic()
    with open(log_path, "w", encoding="utf-8") as log:
        try:
            status = subprocess.run(command, shell=True, cwd=ROOT, env=test_env, stdout=log,
                                    stderr=subprocess.STDOUT, timeout=limit, check=False).returncode
        except subprocess.TimeoutExpired:
            status = "timeout"
    seconds = time.monotonic() - start
    if status == 0 and not data_path.exists():
        status = "no data"
    return name, status, seconds


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--build", default="build/cov", help="build folder, relative to the repository")
    parser.add_argument("--tests", default="dv/cov/tests.txt", help="file naming the test groups to run")
    parser.add_argument("--jobs", type=int, default=2)
    parser.add_argument("--timeout", type=int, default=1800, help="limit in seconds for one test group")
    args = parser.parse_args()

    # Check the tools and the test names
    for tool in ("verilator", "verilator_coverage", "make"):
        if not shutil.which(tool):
            print(f"coverage: {tool} is not on PATH")
            return 2
    groups = read_groups()
    names = read_subset(ROOT / args.tests)
    unknown = [name for name in names if name not in groups]
    if unknown or not names:
        print(f"coverage: no such test group: {' '.join(unknown) or '(empty list)'}")
        return 2

    # Point every testbench at its own build folder and at Verilator with coverage
    build = ROOT / args.build
    shutil.rmtree(build / "data", ignore_errors=True)
    for folder in ("data", "logs"):
        (build / folder).mkdir(parents=True, exist_ok=True)
    env = dict(os.environ)
    env["PATH"] = f"{ROOT / 'dv/cov/bin'}{os.pathsep}{env.get('PATH', '')}"
    env["TOP_VERIF_JOBS"] = "2"
    for variable, folder in BENCH_DIRS.items():
        env[variable] = f"{args.build}/{folder}"

    # Run the first test of each testbench alone, since it builds the testbench
    first = {}
    for name in names:
        first.setdefault(bench_of(groups[name]), name)
    results = []
    started = time.monotonic()
    for bench, name in first.items():
        print(f"coverage: building {bench} with {name}", flush=True)
        results.append(run_test(name, groups[name], env, build, args.timeout))
        print(f"coverage: {name} {'passed' if results[-1][1] == 0 else results[-1][1]} in {results[-1][2]:.0f} s",
              flush=True)
    build_seconds = time.monotonic() - started

    # Run the rest side by side
    rest = [name for name in names if name not in first.values()]
    started = time.monotonic()
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        jobs = [pool.submit(run_test, name, groups[name], env, build, args.timeout) for name in rest]
        for done, job in enumerate(concurrent.futures.as_completed(jobs), 1):
            name, status, seconds = job.result()
            results.append((name, status, seconds))
            print(f"coverage: [{done}/{len(rest)}] {name} {'passed' if status == 0 else status} in {seconds:.0f} s",
                  flush=True)
    run_seconds = time.monotonic() - started
    print(f"coverage: first tests with builds {build_seconds:.0f} s, other tests {run_seconds:.0f} s", flush=True)

    # Merge the data of every test that passed
    failed = [(name, status) for name, status, _seconds in results if status != 0]
    data = sorted(str(path) for path in (build / "data").glob("*.dat"))
    if not data:
        print("FAIL coverage: no test wrote coverage data")
        return 1
    merged = build / "merged.dat"
    subprocess.run(["verilator_coverage", "--write", str(merged), *data], cwd=ROOT, check=True,
                   stdout=subprocess.DEVNULL)
    shutil.rmtree(build / "annotate", ignore_errors=True)
    subprocess.run(["verilator_coverage", "--annotate", str(build / "annotate"), "--annotate-all",
                    "--annotate-points", "--annotate-min", "1", str(merged)], cwd=ROOT, check=True,
                   stdout=subprocess.DEVNULL)
    print(f"coverage: merged {len(data)} data files into {merged.relative_to(ROOT)}, "
          f"annotated sources in {(build / 'annotate').relative_to(ROOT)}", flush=True)

    # Report per file
    report = subprocess.run([sys.executable, str(ROOT / "dv/cov/cov_report.py"), str(merged),
                             "--csv", str(build / "coverage.csv")], cwd=ROOT, check=False)
    for name, status in failed:
        print(f"  test {name}: {status}, log {(build / 'logs' / name).relative_to(ROOT)}.log")
    if failed:
        print("FAIL coverage: a test failed or wrote no data")
        return 1
    return report.returncode


if __name__ == "__main__":
    sys.exit(main())
