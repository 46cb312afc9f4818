#!/usr/bin/env python3
"""Expected companded codes of every 16-bit word, from the NumPy reference."""

import argparse
import sys
from pathlib import Path

import numpy as np

ROOT = Path(__file__).resolve().parents[3]
sys.path.insert(0, str(ROOT / "dv" / "ref"))
import fdmt_ref as ref  # noqa: E402

WORD_BITS = 16
SCALES = 8
VALUE_BITS = 12


def tie_flags(words, byte, scale):
    """Words that lie exactly halfway between two levels of their exponent."""
    exponent = (byte >> 4) & 7
    saturated = np.abs(words) >= 2016 << scale
    shift = scale + np.maximum(exponent, 1) - 1
    error = np.abs(np.abs(ref.decode(byte, scale)) - np.abs(words))
    return (shift >= 1) & ~saturated & (2 * error == (1 << shift))


def write_hex(path, values, digits):
    path.write_text("".join(f"{int(value):0{digits}x}\n" for value in values))


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("out", type=Path, help="folder of the expectation files")
    args = parser.parse_args()
    args.out.mkdir(parents=True, exist_ok=True)

    # Order words by their 16-bit pattern, as the testbench drives them
    pattern = np.arange(1 << WORD_BITS, dtype=np.int64)
    words = np.where(pattern >= 1 << (WORD_BITS - 1), pattern - (1 << WORD_BITS), pattern)

    # Ring code at every code scale the 3-bit field can select
    ring = []
    ties = saturated = 0
    for scale in range(SCALES):
        byte, _ = ref.encode(words, scale)
        tie = tie_flags(words, byte, scale)
        ties += int(tie.sum())
        saturated += int((np.abs(words) >= 2016 << scale).sum())
        ring.append((tie.astype(np.int64) << 8) | byte)
    write_hex(args.out / "ring.hex", np.concatenate(ring), 3)
    print(f"expect: ring code of {SCALES} x {1 << WORD_BITS} words, {ties} ties, {saturated} saturated")

    # Plane code, scale 0, with its decoded value
    byte, _ = ref.encode(words, 0)
    value = ref.decode(byte, 0) & ((1 << VALUE_BITS) - 1)
    tie = tie_flags(words, byte, 0)
    write_hex(args.out / "plane.hex", (tie.astype(np.int64) << 20) | (value << 8) | byte, 6)
    print(f"expect: plane code of {1 << WORD_BITS} words, {int(tie.sum())} ties")
    return 0


if __name__ == "__main__":
    sys.exit(main())
