#!/usr/bin/env python3
"""Pass-0 rows of a testbench run against the NumPy track sums."""

import argparse
import sys
from pathlib import Path

import numpy as np

ROOT = Path(__file__).resolve().parents[3]
sys.path.insert(0, str(ROOT / "dv" / "ref"))
import fdmt_ref as ref  # noqa: E402

BLOCK = 32


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("stem", help="dump prefix, for example build/fdmt_verif/basic_1")
    parser.add_argument("--config", default="small")
    args = parser.parse_args()

    geo = ref.Geometry(args.config)
    in_path = Path(args.stem + "_pass0_input.bin")
    rows_path = Path(args.stem + "_pass0_rows.bin")
    if not in_path.exists() or not rows_path.exists():
        print(f"FAIL fdmt_track: {in_path} or {rows_path} is missing")
        return 1

    # Load the input spectra and the rows the design reported
    x = np.fromfile(in_path, dtype=np.int8).astype(np.int64).reshape(-1, geo.channels).T
    words = np.fromfile(rows_path, dtype=np.int16).astype(np.int64)
    blocks = min(x.shape[1] // BLOCK, words.size // (geo.delays * BLOCK))
    if blocks == 0:
        print("FAIL fdmt_track: no whole block in the dump")
        return 1
    x = x[:, :blocks * BLOCK]
    words = np.concatenate(list(words[:blocks * geo.delays * BLOCK].reshape(blocks, geo.delays, BLOCK)), axis=1)
    print(f"checking {geo.delays} rows x {blocks * BLOCK} samples of pass 0", flush=True)

    scale = geo.formats[0]["scale"][geo.iterations]
    rows = words * 2**scale
    expect = ref.fdmt(geo, x, 0)
    faults = 0

    # Compare with the rounded NumPy recursion
    differ = int((rows != expect["rows"]).sum())
    if differ:
        r, t = np.argwhere(rows != expect["rows"])[0]
        print(f"  {differ} words differ from the NumPy recursion, first delay {r} sample {t}: "
              f"design {rows[r, t]} numpy {expect['rows'][r, t]}")
        faults += 1

    # Check every row against its brute-force track sum
    worst = 0
    for d in range(geo.delays):
        error = np.abs(rows[d] - ref.track_sum(geo, x, d))
        bound = expect["bound_exact"][d]
        worst = max(worst, int(error.max()))
        if (error > bound).any():
            t = int(np.argmax(error - bound))
            print(f"  delay {d} sample {t}: error {int(error[t])} above the bound {int(bound[t])}")
            faults += 1
        if d % 32 == 31:
            print(f"  delays 0 to {d} checked, largest error {worst}", flush=True)

    linear = geo.formats[0]["linear"]
    note = (f"every code linear, linear bound {linear}" if expect["linear"]
            else f"codes beyond the linear range, full bound {geo.formats[0]['worst']}")
    figures = f"rows={geo.delays} samples={blocks * BLOCK} differ={differ} max_error={worst} ({note})"
    if expect["linear"] and worst > linear:
        faults += 1
    print(("PASS" if faults == 0 else "FAIL") + f" fdmt_track {figures}")
    return 0 if faults == 0 else 1


if __name__ == "__main__":
    sys.exit(main())
