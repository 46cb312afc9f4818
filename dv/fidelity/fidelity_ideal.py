#!/usr/bin/env python3
"""Ideal S/N of sky pulses by brute-force dedispersion at their true sweep."""

import argparse
import csv
import sys

import numpy as np


def centre_leads(sweep, channels, band_low, band_high):
    centres = band_low + (band_high - band_low) * (np.arange(channels) + 0.5) / channels
    share = (band_low**-2.0 - centres**-2.0) / (band_low**-2.0 - band_high**-2.0)
    return sweep * share


def ideal_snr(offsets, channels, values, pulse, sigma, args):
    sweep = float(pulse["sweep"])
    width = int(pulse["width"])
    leads = centre_leads(sweep, args.channels, args.band_low, args.band_high)

    # Move every entry forward by its channel's lead, as a float, rounded to a sample
    moved = offsets.astype(np.int64) + np.rint(leads[channels]).astype(np.int64)
    series = np.bincount(moved, weights=values.astype(np.float64))

    # Boxcar of the true width
    longest = 4 * width + int(np.ceil(sweep / args.channels)) + 64
    if series.size < longest:
        series = np.pad(series, (0, longest - series.size))
    total = np.concatenate(([0.0], np.cumsum(series)))
    scale = sigma * np.sqrt(args.channels)
    ideal = (total[width:] - total[:-width]).max() / (scale * np.sqrt(width))

    # Best boxcar of any width up to the longest the smeared pulse can fill
    matched = max((total[span:] - total[:-span]).max() / (scale * np.sqrt(span))
                  for span in range(1, longest + 1))
    return ideal, matched


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("stem", help="files STEM_pulses.csv, STEM_signal.bin, STEM_noise.bin")
    parser.add_argument("--channels", type=int, required=True)
    parser.add_argument("--beams", type=int, required=True)
    parser.add_argument("--band-low", type=float, default=1200.0)
    parser.add_argument("--band-high", type=float, default=1600.0)
    args = parser.parse_args()

    with open(args.stem + "_pulses.csv", newline="") as handle:
        pulses = list(csv.DictReader(handle))
    signal = np.fromfile(args.stem + "_signal.bin", dtype=np.uint8)
    noise = np.fromfile(args.stem + "_noise.bin", dtype=np.uint8).astype(np.float64)
    print(f"fidelity_ideal: {len(pulses)} pulses, {args.channels} channels", file=sys.stderr)

    # Noise of each beam from its pulse-free spectra, channel means removed
    rows = noise.size // args.channels
    if rows % args.beams or rows == 0:
        print("fidelity_ideal: noise file does not split into beams", file=sys.stderr)
        return 2
    noise = noise.reshape(args.beams, rows // args.beams, args.channels)
    sigma = (noise - noise.mean(axis=1, keepdims=True)).std(axis=(1, 2))
    print("fidelity_ideal: noise sigma " + " ".join(f"{s:.3f}" for s in sigma), file=sys.stderr)

    offset = 0
    for pulse in pulses:
        count = int(pulse["entries"])
        size = 5 * count
        if offset + size > signal.size:
            print(f"fidelity_ideal: data ends inside pulse {pulse['pulse']}", file=sys.stderr)
            return 2
        block = signal[offset : offset + size]
        offsets = block[: 2 * count].view(np.uint16)
        channels = block[2 * count : 4 * count].view(np.uint16)
        values = block[4 * count :].view(np.int8)
        offset += size
        ideal, matched = ideal_snr(offsets, channels, values, pulse, sigma[int(pulse["beam"])], args)

        # Print the ideal and the matched-filter S/N
        print(f"{pulse['pulse']} {ideal:.4f} {matched:.4f}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
