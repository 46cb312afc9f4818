#!/usr/bin/env python3
"""Test runner of make test and make formal."""

import argparse
import os
import shutil
import signal
import subprocess
import sys
import time
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
SEPARATOR = " | "
BUILD_ERROR = 2
LISTS = [ROOT / "dv/tests/tests.list", ROOT / "dv/unit/mutkill/tests.list"]
DURATIONS = ROOT / "dv/tests/durations.list"
PROOF_SCRIPT = "dv/formal/run_sby.sh"
COVERAGE_SKIP = ROOT / "dv/cov/skip.txt"
COVERAGE_BENCHES = {
    "TOP_VERIF_DIR": "top",
    "MM_VERIF_DIR": "mm",
    "FDMT_VERIF_DIR": "fdmt",
    "BE_VERIF_DIR": "be",
    "MUTKILL_VERIF_DIR": "mutkill",
    "COUNTER_VERIF_DIR": "counter",
    "PRIM_VERIF_DIR": "prim",
    "INGEST_VERIF_DIR": "ingest",
    "OFFCODE_VERIF_DIR": "offcode",
    "RINGWR_VERIF_DIR": "ringwr",
    "TRIAL_VERIF_DIR": "trial",
}
UNLISTED_SECONDS = 120.0
UNLISTED_BUILD = 60.0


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


def is_proof(command):
    return PROOF_SCRIPT in command


def unlisted_proofs(groups):
    """Return the proofs of dv/formal that no group runs."""
    named = set()
    for _, _, command in groups:
        words = command.split()
        for position, word in enumerate(words[:-1]):
            if word.endswith(PROOF_SCRIPT):
                named.add(words[position + 1])
    folders = {path.parent.name for path in (ROOT / "dv/formal").glob("*/*.sby")}
    return sorted(folders - named)


def read_durations(path):
    """Return the expected run time of each group and the build time of each script."""
    runs, builds = {}, {}
    if not path.exists():
        return runs, builds
    for number, raw in enumerate(path.read_text().splitlines(), start=1):
        fields = raw.split("#", 1)[0].split()
        if not fields:
            continue
        try:
            if fields[0] == "build" and len(fields) == 3:
                builds[fields[1]] = float(fields[2])
            elif len(fields) == 2:
                runs[fields[0]] = float(fields[1])
            else:
                raise ValueError
        except ValueError:
            sys.exit(f"{path}:{number}: expected name seconds or build script seconds")
    return runs, builds


def schedule(groups, runs, builds, key_of):
    """Order the groups longest first and pick the group that builds each script's testbench.

    The builder of a script is its shortest group, so that the others can start
    soon, and it ranks by the whole chain it starts: the build, its own run
    and the longest group waiting on it.
    """
    members = {}
    for item in groups:
        members.setdefault(key_of(item[1]), []).append(item)
    rank = {}
    builders = set()
    work = 0.0
    for key, items in members.items():
        script = key.split(PLAIN_BUILD)[0]
        build = builds.get(script, UNLISTED_BUILD if script.endswith((".sh", ".py")) else 0.0)
        for index, (name, _, _) in items:
            rank[index] = runs.get(name, UNLISTED_SECONDS)
            work += rank[index]
        if build <= 0 or len(items) < 2:
            continue
        work += build
        first = min(items, key=lambda item: (rank[item[0]], item[0]))
        rest = [rank[index] for index, _ in items if index != first[0]]
        rank[first[0]] = build + rank[first[0]] + max(rest)
        builders.add(key)
    ordered = sorted(groups, key=lambda item: (-rank[item[0]], item[0]))
    return ordered, builders, work


def read_coverage_skip(path):
    """Groups that run without coverage, each with its reason."""
    skip = {}
    for number, raw in enumerate(path.read_text().splitlines(), start=1):
        line = raw.strip()
        if not line or line.startswith("#"):
            continue
        fields = [field.strip() for field in line.split("|")]
        if len(fields) != 2 or not all(fields):
            sys.exit(f"{path}:{number}: expected name | reason")
        skip[fields[0]] = fields[1]
    return skip


def coverage_environment(folder, name):
    """Build into the coverage folders with the coverage wrapper, and name the group's data files."""
    env = {"PATH": f"{ROOT / 'dv/cov/bin'}{os.pathsep}{os.environ.get('PATH', '')}",
           "MFRB_COV_FILE": str(folder / "data" / f"{name}.%p.dat"),
           "TOP_VERIF_SAVABLE": "0"}
    for variable, bench in COVERAGE_BENCHES.items():
        env[variable] = os.path.relpath(folder / bench, ROOT)
    return env


def build_environment(extra=None, build_jobs=1):
    """Return the environment of a group, with one FDMT thread and ccache where it is installed."""
    env = dict(os.environ, TMPDIR="/tmp", **(extra or {}))

    # Compile with the cores that the other groups leave free
    env.setdefault("MFRB_BUILD_JOBS", str(build_jobs))
    env.setdefault("TOP_VERIF_JOBS", env["MFRB_BUILD_JOBS"])

    # Build the full-size FDMT testbench without threads. Its threads meet at
    # every evaluation, so beside other groups they spent their cores waiting.
    env.setdefault("FDMT_THREADS", "1")

    # Share objects between the Verilator builds
    if shutil.which("ccache") and "OBJCACHE" not in env:
        env["OBJCACHE"] = "ccache"
        env.setdefault("CCACHE_DIR", str(ROOT / "build/ccache"))
        env.setdefault("CCACHE_BASEDIR", str(ROOT))
        env.setdefault("CCACHE_NOHASHDIR", "true")
    return env


def start_group(command, log_path, extra=None, build_jobs=1):
    env = build_environment(extra, build_jobs)
    log = log_path.open("w")
    process = subprocess.Popen(["bash", "-c", command], cwd=ROOT, env=env,
                               stdin=subprocess.DEVNULL, stdout=log,
                               stderr=subprocess.STDOUT, start_new_session=True)
    return process, log


PLAIN_BUILD = " on the normal build"
SHARED_SCRIPTS = {"dv/tests/run_checkpoint.sh": "dv/tests/run_top.sh"}


def family(command):
    """Groups that share a script also share its build, so the first one builds alone."""
    for word in command.split():
        if word.endswith((".sh", ".py")):
            return SHARED_SCRIPTS.get(word, word)
    return command


def tail(path, lines):
    text = path.read_text(errors="replace").splitlines()
    return "\n".join("    " + line for line in text[-lines:])


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--list", type=Path, action="append",
                        help="test list, repeatable; the default is every list of the tree")
    parser.add_argument("--only", default="", help="comma-separated group names")
    parser.add_argument("--timeout", type=int, default=1800, help="seconds per group")
    parser.add_argument("--log-dir", type=Path, default=ROOT / "build/tests")
    parser.add_argument("--select", choices=["all", "simulation", "formal"], default="all",
                        help="run the proofs of dv/formal, the other groups, or both")
    parser.add_argument("--durations", type=Path, default=DURATIONS,
                        help="expected run times that set the order")
    parser.add_argument("--jobs", type=int, default=max(1, min(4, (os.cpu_count() or 2) // 2)),
                        help="groups run at once")
    parser.add_argument("--coverage", type=Path,
                        help="build with coverage and write each group's data to this folder")
    args = parser.parse_args()

    groups = []
    for path in args.list or [path for path in LISTS if path.exists()]:
        groups += read_list(path)
    if args.only:
        wanted = set(args.only.split(","))
        unknown = wanted - {name for name, _, _ in groups}
        if unknown:
            sys.exit(f"unknown test groups: {', '.join(sorted(unknown))}")
        groups = [group for group in groups if group[0] in wanted]
    if args.select == "formal" and not args.only:
        missing = unlisted_proofs(groups)
        if missing:
            print(f"run_tests: no test group runs the proofs {', '.join(missing)}")
            print(f"0 passed, {len(missing)} failed", flush=True)
            return 1
    if args.select != "all" and not args.only:
        groups = [group for group in groups if is_proof(group[2]) == (args.select == "formal")]
    if not groups:
        sys.exit("no test groups to run")
    args.log_dir.mkdir(parents=True, exist_ok=True)

    # Start the coverage data afresh and note which groups must leave some
    counted = set()
    if args.coverage:
        folder = args.coverage if args.coverage.is_absolute() else ROOT / args.coverage
        skip = read_coverage_skip(COVERAGE_SKIP)
        shutil.rmtree(folder / "data", ignore_errors=True)
        (folder / "data").mkdir(parents=True)
        counted = {name for name, _, command in groups if name not in skip and not is_proof(command)}
        with (folder / "groups.txt").open("w") as handle:
            for name, _, _ in groups:
                handle.write(f"{name} | {'counted' if name in counted else 'skipped: ' + skip.get(name, 'proof')}\n")
        print(f"run_tests: coverage into {os.path.relpath(folder, ROOT)}, {len(counted)} groups counted, "
              f"{len(groups) - len(counted)} run without coverage", flush=True)

    passed = failed = 0
    blocking = []
    known_failures = []
    measured = {}
    runs, builds = read_durations(args.durations)

    # A group that runs without coverage in a coverage run builds the normal testbench of its script
    def key_of(group):
        name, _, command = group
        return family(command) + (PLAIN_BUILD if args.coverage and name not in counted else "")

    pending, shared, work = schedule(list(enumerate(groups, start=1)), runs, builds, key_of)
    build_jobs = int(os.environ.get("MFRB_BUILD_JOBS", max(1, len(os.sched_getaffinity(0)) // args.jobs)))
    print(f"run_tests: {len(groups)} groups, {args.jobs} at once, longest first, "
          f"about {work:.0f} s of work, builds on {build_jobs} jobs", flush=True)
    running = {}
    began = time.monotonic()
    built = set()
    building = set()

    def report(index, name, known, status, timed_out, seconds, cpu, builder, log_path):
        nonlocal passed, failed
        spent = f"in {seconds:.1f} s, CPU {cpu:.1f} s{' with the build' if builder else ''}"
        if status == 0:
            passed += 1
            note = " (listed as a known issue, now passes)" if known else ""
            print(f"[{index}/{len(groups)}] {name}: PASS {spent}{note}", flush=True)
            return
        failed += 1
        if timed_out:
            verdict = f"TIMEOUT after {args.timeout} s"
        elif status == BUILD_ERROR:
            verdict = "BUILD ERROR"
        else:
            verdict = f"FAIL (exit {status})"
        print(f"[{index}/{len(groups)}] {name}: {verdict} {spent}, "
              f"log {os.path.relpath(log_path, ROOT)}")
        if log_path.stat().st_size:
            print(tail(log_path, 15), flush=True)
        if known:
            known_failures.append((name, known))
        else:
            blocking.append(name)

    while pending or running:
        # Start what may start
        for item in list(pending):
            if len(running) >= args.jobs:
                break
            index, (name, known, command) = item
            key = key_of((name, known, command))
            if key in building:
                continue
            if key in shared and key not in built:
                building.add(key)
            pending.remove(item)
            log_path = args.log_dir / f"{name}.log"
            print(f"[{index}/{len(groups)}] {name}: {command}", flush=True)
            extra = coverage_environment(folder, name) if name in counted else None
            process, log = start_group(command, log_path, extra, build_jobs)
            running[process.pid] = (process, log, index, name, known, key, log_path,
                                    time.monotonic())

        # Collect what has finished. The CPU time of wait4 includes every process of
        # the group that was waited for, builds included.
        time.sleep(0.2)
        for pid in list(running):
            process, log, index, name, known, key, log_path, start = running[pid]
            seconds = time.monotonic() - start
            timed_out = False
            done, wait_status, usage = os.wait4(pid, os.WNOHANG)
            if not done and seconds > args.timeout:
                os.killpg(pid, signal.SIGKILL)
                done, wait_status, usage = os.wait4(pid, 0)
                timed_out = True
            if not done:
                continue
            status = None if timed_out else os.waitstatus_to_exitcode(wait_status)
            process.returncode = status if status is not None else -signal.SIGKILL
            cpu = usage.ru_utime + usage.ru_stime
            log.close()
            del running[pid]
            builder = key in building
            if builder:
                building.discard(key)
                built.add(key)
            measured[name] = (seconds, cpu)
            report(index, name, known, status, timed_out, seconds, cpu, builder, log_path)

    # Keep the measured times, for updating the durations list
    with (args.log_dir / f"durations-{args.select}.txt").open("w") as handle:
        for name, (seconds, cpu) in sorted(measured.items(), key=lambda item: -item[1][1]):
            handle.write(f"{name} {seconds:.0f}  # CPU {cpu:.0f}\n")
    total = sum(cpu for _, cpu in measured.values())
    print(f"run_tests: {len(measured)} groups used {total:.0f} CPU seconds "
          f"in {time.monotonic() - began:.0f} s", flush=True)

    for name, reason in known_failures:
        print(f"known issue: {name}: {reason}")
    if blocking:
        print(f"failing groups: {', '.join(blocking)}")
    print(f"{passed} passed, {failed} failed", flush=True)
    return 1 if blocking else 0


if __name__ == "__main__":
    sys.exit(main())
