#!/usr/bin/env python3
"""Ideal matched-filter S/N of injected dispersed pulses."""

import argparse
import csv
import sys

import numpy as np


def channel_delays(sweep, channels, band_low, band_high):
    # Channel centres, channel 0 lowest, delay relative to the bottom of the band
    centres = band_low + (band_high - band_low) * (np.arange(channels) + 0.5) / channels
    share = (band_low**-2 - centres**-2) / (band_low**-2 - band_high**-2)
    return sweep * share


def ideal_snr(injected, free, sweep, width, band_low, band_high, widest=0):
    """S/N of a boxcar of the true width, and the best over widths 1 to widest when asked."""
    samples, channels = injected.shape
    signal = injected.astype(np.float64) - free.astype(np.float64)
    noise = free.astype(np.float64) - free.mean(axis=0)
    sigma = noise.std()

    # Shift every channel back by its delay and sum over the band
    shifts = np.rint(channel_delays(sweep, channels, band_low, band_high)).astype(int)
    series = np.zeros(samples)
    for c in range(channels):
        s = shifts[c]
        series[s:] += signal[: samples - s, c] if s > 0 else signal[:, c]

    # Boxcar at the true width
    def boxcar(length):
        box = np.convolve(series, np.ones(length), mode="valid")
        return box.max() / (sigma * np.sqrt(channels * length))

    snr = boxcar(width)
    if widest <= 0:
        return snr, None

    # Any width collects the smear within each channel, a bound for every search width
    best = max(boxcar(length) for length in range(1, min(widest, samples) + 1))
    return snr, best


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("meta", help="CSV with pulse, beam, sweep, width, window")
    parser.add_argument("data", help="injected and pulse-free spectra, uint8")
    parser.add_argument("--channels", type=int, required=True)
    parser.add_argument("--band-low", type=float, default=1200.0)
    parser.add_argument("--band-high", type=float, default=1600.0)
    parser.add_argument("--widest", type=int, default=0,
                        help="also print the best S/N over boxcar widths 1 to this")
    args = parser.parse_args()

    with open(args.meta, newline="") as handle:
        pulses = list(csv.DictReader(handle))
    data = np.fromfile(args.data, dtype=np.uint8)
    print(f"snr_ideal: {len(pulses)} pulses, {args.channels} channels", file=sys.stderr)

    offset = 0
    for pulse in pulses:
        window = int(pulse["window"])
        size = window * args.channels
        if offset + 2 * size > data.size:
            print(f"snr_ideal: data ends inside pulse {pulse['pulse']}", file=sys.stderr)
            return 2
        injected = data[offset : offset + size].reshape(window, args.channels)
        free = data[offset + size : offset + 2 * size].reshape(window, args.channels)
        offset += 2 * size
        snr, best = ideal_snr(injected, free, float(pulse["sweep"]), int(pulse["width"]),
                              args.band_low, args.band_high, args.widest)
        if best is None:
            print(f"{pulse['pulse']} {snr:.4f}")
        else:
            print(f"{pulse['pulse']} {snr:.4f} {best:.4f}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
