#!/usr/bin/env python3
"""Ideal matched-filter S/N of pulses added by the injector."""

import argparse
import csv
import sys

import numpy as np


def centre_delays(sweep, channels, band_low, band_high):
    # Delay of each channel centre behind the bottom of the band, in samples
    centres = band_low + (band_high - band_low) * (np.arange(channels) + 0.5) / channels
    share = (band_low**-2.0 - centres**-2.0) / (band_low**-2.0 - band_high**-2.0)
    return sweep * share


def full_rate_delay(trial, delays):
    if trial < delays:
        return trial
    if trial < delays * 3 // 2:
        return 2 * trial - delays
    return 4 * trial - 4 * delays


def ideal_snr(before, after, shifts, width, start, zero_dm):
    samples, channels = before.shape
    signal = after.astype(np.float64) - before.astype(np.float64)
    sigma2 = before.astype(np.float64).var(axis=0).mean()

    # Zero-DM leaves the noise of a spectrum summing to zero over the channels,
    # so the raw level is 1 / (1 - 1/C) above what each channel shows
    if zero_dm:
        sigma2 /= 1.0 - 1.0 / channels

    # Shift every channel back to the bottom of the band
    series = np.zeros(samples)
    for c in range(channels):
        shift = shifts[c]
        series[shift:] += signal[: samples - shift, c]

    # Boxcar of the true width, ending near the arrival
    best = 0.0
    for end in range(max(width, start), min(samples, start + 2 * width) + 1):
        first = end - width
        peak = series[first:end].sum()

        # Channel-samples the boxcar takes from each spectrum, and the noise they carry
        taken = np.zeros(samples + 1)
        low = np.clip(first - shifts, 0, samples)
        high = np.clip(end - shifts, 0, samples)
        np.add.at(taken, low, 1.0)
        np.add.at(taken, high, -1.0)
        k = np.cumsum(taken)[:samples]
        variance = sigma2 * (k - k * k / channels).sum() if zero_dm else sigma2 * k.sum()
        if variance > 0:
            best = max(best, peak / np.sqrt(variance))
    return best


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("meta", help="CSV with pulse, trial, width, start, window")
    parser.add_argument("data", help="normalized spectra without and with the pulse, int8")
    parser.add_argument("--channels", type=int, required=True)
    parser.add_argument("--delays", type=int, required=True)
    parser.add_argument("--band-low", type=float, default=1200.0)
    parser.add_argument("--band-high", type=float, default=1600.0)
    parser.add_argument("--zero-dm", action="store_true", help="spectra had zero-DM subtraction")
    args = parser.parse_args()

    with open(args.meta, newline="") as handle:
        pulses = list(csv.DictReader(handle))
    data = np.fromfile(args.data, dtype=np.int8)
    print(f"usecase_snr: {len(pulses)} pulses, {args.channels} channels", file=sys.stderr)

    offset = 0
    for pulse in pulses:
        window = int(pulse["window"])
        size = window * args.channels
        if offset + 2 * size > data.size:
            print(f"usecase_snr: data ends inside pulse {pulse['pulse']}", file=sys.stderr)
            return 2
        before = data[offset : offset + size].reshape(window, args.channels)
        after = data[offset + size : offset + 2 * size].reshape(window, args.channels)
        offset += 2 * size

        sweep = full_rate_delay(int(pulse["trial"]), args.delays)
        delays = centre_delays(sweep, args.channels, args.band_low, args.band_high)
        shifts = np.rint(delays).astype(int)

        # The sample of the window where the pulse reaches the bottom of the band
        start = int(pulse["start"])
        snr = ideal_snr(before, after, shifts, int(pulse["width"]), start, args.zero_dm)
        print(f"{pulse['pulse']} {snr:.4f}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
