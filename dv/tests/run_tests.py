#!/usr/bin/env python3
"""Test runner of make test."""

import argparse
import os
import signal
import subprocess
import sys
import time
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
SEPARATOR = " | "
BUILD_ERROR = 2


def read_list(path):
    groups = []
    for number, raw in enumerate(path.read_text().splitlines(), start=1):
        line = raw.strip()
        if not line or line.startswith("#"):
            continue
        fields = line.split(SEPARATOR, 2)
        if len(fields) != 3:
            sys.exit(f"{path}:{number}: expected name | known issue | command")
        name, known, command = (field.strip() for field in fields)
        groups.append((name, "" if known == "-" else known, command))
    return groups


def run_group(command, log_path, timeout):
    env = dict(os.environ, TMPDIR="/tmp")
    with log_path.open("w") as log:
        process = subprocess.Popen(["bash", "-c", command], cwd=ROOT, env=env,
                                   stdin=subprocess.DEVNULL, stdout=log,
                                   stderr=subprocess.STDOUT, start_new_session=True)
        try:
            return process.wait(timeout=timeout), False
        except subprocess.TimeoutExpired:
            os.killpg(process.pid, signal.SIGKILL)
            process.wait()
            return None, True


def tail(path, lines):
    text = path.read_text(errors="replace").splitlines()
    return "\n".join("    " + line for line in text[-lines:])


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--list", type=Path, default=ROOT / "dv/tests/tests.list")
    parser.add_argument("--only", default="", help="comma-separated group names")
    parser.add_argument("--timeout", type=int, default=1800, help="seconds per group")
    parser.add_argument("--log-dir", type=Path, default=ROOT / "build/tests")
    args = parser.parse_args()

    groups = read_list(args.list)
    if args.only:
        wanted = set(args.only.split(","))
        unknown = wanted - {name for name, _, _ in groups}
        if unknown:
            sys.exit(f"unknown test groups: {', '.join(sorted(unknown))}")
        groups = [group for group in groups if group[0] in wanted]
    if not groups:
        sys.exit("no test groups to run")
    args.log_dir.mkdir(parents=True, exist_ok=True)

    passed = failed = 0
    blocking = []
    known_failures = []
    for index, (name, known, command) in enumerate(groups, start=1):
        print(f"[{index}/{len(groups)}] {name}: {command}", flush=True)
        log_path = args.log_dir / f"{name}.log"
        start = time.monotonic()
        status, timed_out = run_group(command, log_path, args.timeout)
        seconds = time.monotonic() - start
        if status == 0:
            passed += 1
            note = " (listed as a known issue, now passes)" if known else ""
            print(f"    PASS in {seconds:.1f} s{note}", flush=True)
            continue

        failed += 1
        if timed_out:
            verdict = f"TIMEOUT after {args.timeout} s"
        elif status == BUILD_ERROR:
            verdict = "BUILD ERROR"
        else:
            verdict = f"FAIL (exit {status})"
        print(f"    {verdict} in {seconds:.1f} s, log {os.path.relpath(log_path, ROOT)}")
        if log_path.stat().st_size:
            print(tail(log_path, 15), flush=True)
        if known:
            known_failures.append((name, known))
        else:
            blocking.append(name)

    for name, reason in known_failures:
        print(f"known issue: {name}: {reason}")
    if blocking:
        print(f"failing groups: {', '.join(blocking)}")
    print(f"{passed} passed, {failed} failed", flush=True)
    return 1 if blocking else 0


if __name__ == "__main__":
    sys.exit(main())
