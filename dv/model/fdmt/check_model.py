#!/usr/bin/env python3
"""FDMT model against the table packages and the NumPy reference."""

import argparse
import os
import re
import subprocess
import sys
from pathlib import Path

import numpy as np

ROOT = Path(__file__).resolve().parents[3]
BUILD = ROOT / os.environ.get("FDMT_VERIF_DIR", "build/fdmt_verif")
TOOL = BUILD / "fdmt_dump"
SOURCES = sorted((ROOT / "dv" / "model" / "fdmt").glob("*.cpp")) + [ROOT / "dv" / "model" / "mfrb_model_inj.cpp"]

sys.path.insert(0, str(ROOT / "dv" / "ref"))
import fdmt_ref as ref  # noqa: E402


def build_tool():
    BUILD.mkdir(parents=True, exist_ok=True)
    newest = max(path.stat().st_mtime for path in SOURCES + sorted(SOURCES[0].parent.glob("*.h")))
    if TOOL.exists() and TOOL.stat().st_mtime > newest:
        return
    print("building the model tool", flush=True)
    subprocess.run(["g++", "-std=c++17", "-O2", "-Wall", "-I", str(ROOT / "dv" / "model"), "-o", str(TOOL)] +
                   [str(s) for s in SOURCES],
                   check=True)


def read_package(config):
    path = ROOT / "rtl" / "cfg" / config / "mfrb_fdmt_tab_pkg.sv"
    text = path.read_text()
    values = {}
    pattern = r"localparam int unsigned (\w+)((?:\[\d+\])*) = (.*?);"
    for name, _, body in re.findall(pattern, text, re.S):
        values[name] = [int(v) for v in re.findall(r"\d+", body)]
    return values


def read_model_tables(config):
    out = subprocess.run([str(TOOL), "tables", config], check=True, capture_output=True, text=True)
    values = {}
    for line in out.stdout.splitlines():
        name, *numbers = line.split()
        values[name] = [int(v) for v in numbers]
    return values


def compare_tables(config):
    package = read_package(config)
    model = read_model_tables(config)
    faults = 0
    for name in sorted(set(package) | set(model)):
        if name not in model or name not in package:
            print(f"  {config}: {name} only in the {'package' if name in package else 'model'}")
            faults += 1
            continue
        a, b = package[name], model[name]
        if a != b:
            faults += 1
            diffs = [k for k in range(min(len(a), len(b))) if a[k] != b[k]]
            first = diffs[0] if diffs else min(len(a), len(b))
            print(f"  {config}: {name} differs ({len(a)} package and {len(b)} model entries, "
                  f"{len(diffs)} differ, first at {first}: package {a[first:first + 4]} "
                  f"model {b[first:first + 4]})")
    print(f"{config} tables: {len(model)} names compared, {faults} differ", flush=True)
    return faults


def model_rows(config, pas, x):
    """Rows of the model for a stream that starts at its epoch, as [row, time]."""
    geo_channels = x.shape[0]
    BUILD.mkdir(parents=True, exist_ok=True)
    in_path = BUILD / f"check_in_{config}_{pas}.bin"
    out_path = BUILD / f"check_out_{config}_{pas}.bin"
    x.T.astype(np.int8).tofile(in_path)
    out = subprocess.run([str(TOOL), "rows", config, str(pas), str(in_path), str(out_path)], check=True,
                         capture_output=True, text=True)
    saturated = int(out.stdout.split()[-1])
    blocks = x.shape[1] // 32
    words = np.fromfile(out_path, dtype=np.int16).astype(np.int64)
    words = words.reshape(blocks, -1, 32)
    del geo_channels
    return np.concatenate(list(words), axis=1), saturated


def stimulus(kind, channels, samples, rng):
    if kind == "noise":
        return np.clip(np.rint(rng.normal(0.0, ref.NORM_SIGMA, (channels, samples))), -128, 127)
    if kind == "full_scale":
        return rng.integers(-128, 128, (channels, samples))
    if kind == "saturating":
        # Full scale over half the stream, long enough to saturate late codes
        x = np.clip(np.rint(rng.normal(0.0, ref.NORM_SIGMA, (channels, samples))), -128, 127)
        x[:, samples // 4:3 * samples // 4] = 127
        return x
    # Bright steady stretches and single-sample spikes that saturate the code
    x = np.clip(np.rint(rng.normal(0.0, ref.NORM_SIGMA, (channels, samples))), -128, 127)
    x[:, samples // 4:samples // 4 + 40] = 127
    x[:, samples // 2:samples // 2 + 24] = -128
    x[rng.integers(0, channels, 20), rng.integers(0, samples, 20)] = 127
    return x


def compare_rows(config, pas, kind, samples, seed, track_rows):
    geo = ref.Geometry(config)
    rng = np.random.default_rng(seed)
    x = stimulus(kind, geo.channels, samples, rng).astype(np.int64)
    words, saturated = model_rows(config, pas, x)
    expect = ref.fdmt(geo, x, pas)
    scale = geo.formats[pas]["scale"][geo.iterations]
    first = 0 if pas == 0 else geo.delays // 2
    faults = 0

    # Compare the rounded recursion word for word
    exact_match = np.array_equal(words * 2**scale, expect["rows"])
    if not exact_match:
        bad = np.argwhere(words * 2**scale != expect["rows"])
        r, t = bad[0]
        print(f"  {config} pass {pas} {kind}: {len(bad)} words differ from the NumPy recursion, "
              f"first delay {first + r} t {t}: model {words[r, t] * 2**scale} numpy {expect['rows'][r, t]}")
        faults += 1

    # Check the track sums within the bound from exact sums
    worst = 0
    worst_margin = None
    for k in track_rows:
        d = first + k
        total = ref.track_sum(geo, x, d)
        error = np.abs(words[k] * 2**scale - total)
        bound = expect["bound_exact"][k]
        worst = max(worst, int(error.max()))
        margin = int((bound - error).min())
        worst_margin = margin if worst_margin is None else min(worst_margin, margin)
        if margin < 0:
            t = int(np.argmin(bound - error))
            print(f"  {config} pass {pas} {kind}: delay {d} t {t} error {int(error[t])} "
                  f"above the bound {int(bound[t])}")
            faults += 1
            break
    limit = ""
    if kind == "noise" and expect["linear"]:
        linear = geo.formats[pas]["linear"]
        limit = f", linear bound {linear}"
        if worst > linear:
            print(f"  {config} pass {pas} noise: error {worst} above the linear bound {linear}")
            faults += 1
    print(f"{config} pass {pas} {kind}: {words.shape[0]} rows x {samples} samples, "
          f"recursion {'equal' if exact_match else 'DIFFERENT'}, {len(track_rows)} track sums, "
          f"largest error {worst}{limit}, smallest margin to the bound {worst_margin}, "
          f"{saturated} saturated codes", flush=True)
    return faults


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--full-rows", action="store_true", help="also run pass-0 rows of the full configuration")
    args = parser.parse_args()

    build_tool()
    faults = 0
    for config in ("small", "full"):
        faults += compare_tables(config)

    for pas in range(3):
        rows = 128 if pas == 0 else 64
        for kind, seed in (("noise", 11), ("full_scale", 12), ("bright", 13)):
            faults += compare_rows("small", pas, kind, 32 * 12, seed + 10 * pas, range(rows))
    if args.full_rows:
        faults += compare_rows("full", 0, "noise", 32 * 66, 21, range(0, 2048, 97))
        faults += compare_rows("full", 0, "saturating", 32 * 66, 22, range(0, 2048, 211))

    print(("PASS" if faults == 0 else "FAIL") + f" fdmt_model_check ({faults} faults)")
    return 0 if faults == 0 else 1


if __name__ == "__main__":
    sys.exit(main())
