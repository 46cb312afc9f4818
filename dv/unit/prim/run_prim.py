#!/usr/bin/env python3
"""Build and run the primitive testbench."""

import argparse
import os
import subprocess
import sys
from pathlib import Path

ROOT = Path(__file__).resolve().parents[3]
BUILD_ERROR = 2
SEEDS = (1, 2, 3)
MAX_CYCLES = 400_000


def build(variant, build_dir):
    command = [
        "verilator", "--binary", "--timing", "--assert", "-Wall",
        "--x-initial", "unique", "--x-assign", "unique",
        "--build-jobs", os.environ.get("MFRB_BUILD_JOBS", "2"), "--top-module", "mfrb_prim_tb",
        "--Mdir", str(build_dir), "-o", "prim_tb",
        "rtl/lint/verilator.vlt", "dv/unit/prim/prim.vlt",
        "-f", "dv/unit/prim/prim.f",
    ]
    if variant == "macro":
        command += ["+define+MFRB_ASAP7_MACROS"]
        command += sorted(str(path.relative_to(ROOT)) for path in (ROOT / "rtl/macro").glob("*.sv"))
    print(f"prim: building {variant} in {os.path.relpath(build_dir, ROOT)}", flush=True)
    log_path = build_dir / "build.log"
    build_dir.mkdir(parents=True, exist_ok=True)
    with log_path.open("w") as log:
        status = subprocess.call(command, cwd=ROOT, stdout=log, stderr=subprocess.STDOUT)
    if status != 0:
        print(log_path.read_text(errors="replace")[-4000:])
        print(f"prim: build of {variant} failed")
        return False
    return True


def run(build_dir, seed, max_cycles):
    command = [
        str(build_dir / "prim_tb"), "+verilator+rand+reset+2", f"+verilator+seed+{seed}",
        f"+max_cycles={max_cycles}",
    ]
    result = subprocess.run(command, cwd=ROOT, capture_output=True, text=True)
    output = result.stdout + result.stderr
    passed = result.returncode == 0 and "prim: PASS" in output
    for line in output.splitlines():
        if "error" in line.lower() or line.startswith("prim: ") and "segment" not in line:
            print(f"    {line}")
    print(f"prim: seed {seed} {'passed' if passed else 'FAILED'}", flush=True)
    return passed


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--variant", choices=("flop", "macro"), default="flop")
    parser.add_argument("--seeds", default=",".join(str(seed) for seed in SEEDS))
    parser.add_argument("--max-cycles", type=int, default=MAX_CYCLES)
    args = parser.parse_args()

    build_dir = ROOT / os.environ.get("PRIM_VERIF_DIR", "build/prim") / args.variant
    if not build(args.variant, build_dir):
        return BUILD_ERROR
    seeds = [int(seed) for seed in args.seeds.split(",")]
    failures = sum(not run(build_dir, seed, args.max_cycles) for seed in seeds)
    print(f"prim: {len(seeds) - failures} of {len(seeds)} seeds passed")
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
