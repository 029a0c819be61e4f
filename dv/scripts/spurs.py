#!/usr/bin/env python3
"""Interleaving spurs of a sine capture, and their reduction between two captures.

A capture holds one output word a line, 16 samples in 12.4 fixed point, slot 0 first. The spurs are
the bins at k * fs / 16 +/- fin, folded into the first Nyquist zone, for k = 1 to 15.
"""

import argparse
import sys

import numpy as np

LANES = 16


def load(path):
    words = np.loadtxt(path, dtype=np.float64, ndmin=2)
    if words.shape[1] != LANES:
        sys.exit(f"{path}: {words.shape[1]} samples a line, expected {LANES}")
    return words.reshape(-1) / 16.0


def fold(frequency_bin, length):
    frequency_bin %= length
    return min(frequency_bin, length - frequency_bin)


def spurs(samples):
    length = len(samples)
    window = np.blackman(length)
    spectrum = np.abs(np.fft.rfft((samples - samples.mean()) * window)) ** 2
    spectrum[:4] = 0.0

    # the tone and the bins a window lobe spreads it over
    tone = int(np.argmax(spectrum))
    span = 4

    def power(center):
        low = max(center - span, 0)
        return spectrum[low:center + span + 1].sum()

    carrier = power(tone)
    levels = []
    for k in range(1, LANES):
        for sign in (-1, 1):
            center = fold(k * length // LANES + sign * tone, length)
            if abs(center - tone) > 2 * span:
                levels.append(10.0 * np.log10(power(center) / carrier + 1e-30))
    return tone, max(levels)


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("before")
    parser.add_argument("after", nargs="?")
    parser.add_argument("--reduction", type=float, default=20.0,
                        help="required fall of the largest spur in dB")
    args = parser.parse_args()

    tone, before = spurs(load(args.before))
    print(f"{args.before}: tone in bin {tone}, largest interleaving spur {before:.1f} dBc")
    if args.after is None:
        return 0
    tone_after, after = spurs(load(args.after))
    print(f"{args.after}: tone in bin {tone_after}, largest interleaving spur {after:.1f} dBc")
    reduction = before - after
    verdict = "PASS" if reduction >= args.reduction else "FAIL"
    print(f"{verdict} spur reduction {reduction:.1f} dB, required {args.reduction:.1f} dB")
    return 0 if verdict == "PASS" else 1


if __name__ == "__main__":
    sys.exit(main())
