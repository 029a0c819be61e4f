#!/usr/bin/env python3
"""Interleaving spurs of two sine captures, before and after a calibration round.

A capture holds one output word a line, 16 samples in 12.4 fixed point, slot 0 first. The tone is
sampled coherently (a whole number of cycles in the capture), so each spur at k * fs / 16 +/- fin
falls in one bin of an unwindowed FFT.
"""

import argparse
import sys

import numpy as np

LANES = 16


def load(path):
    words = np.loadtxt(path, dtype=np.float64, ndmin=2)
    if words.shape[1] != LANES:
        raise ValueError(f"{path}: {words.shape[1]} samples a line, expected {LANES}")
    return words.reshape(-1) / 16.0


def spur_bins(length, tone):
    bins = set()
    for k in range(1, LANES):
        for sign in (-1, 1):
            spur = (k * length // LANES + sign * tone) % length
            spur = min(spur, length - spur)
            if spur not in (0, tone):
                bins.add(spur)
    return sorted(bins)


def measure(samples):
    """Tone bin, largest spur and summed spur power in dBc, and the median bin in dBc."""
    length = len(samples)
    if length % LANES:
        raise ValueError(f"{length} samples, not whole words")
    spectrum = np.abs(np.fft.rfft(samples - samples.mean())) ** 2
    tone = int(np.argmax(spectrum[1:])) + 1
    carrier = spectrum[tone]

    # a tone off its bin leaks into the spur bins
    neighbours = max(spectrum[tone - 1], spectrum[tone + 1])
    if neighbours > 1e-6 * carrier:
        raise ValueError(f"tone in bin {tone} is not coherent: neighbour at "
                         f"{10 * np.log10(neighbours / carrier):.1f} dBc")
    power = spectrum[spur_bins(length, tone)] / carrier
    floor = np.median(spectrum[1:]) / carrier
    return tone, 10 * np.log10(power.max()), 10 * np.log10(power.sum()), 10 * np.log10(floor)


def fall(before_path, after_path):
    before = measure(load(before_path))
    after = measure(load(after_path))
    if before[0] != after[0]:
        raise ValueError(f"tone in bin {before[0]} before and {after[0]} after")
    return before, after, before[1] - after[1], before[2] - after[2]


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("before")
    parser.add_argument("after")
    parser.add_argument("--required", type=float, default=20.0,
                        help="fall of the largest spur and of the summed spur power, dB")
    args = parser.parse_args()

    try:
        before, after, largest, summed = fall(args.before, args.after)
    except (OSError, ValueError) as error:
        print(f"FAIL {error}")
        return 1
    for name, (tone, peak, total, floor) in (("before", before), ("after", after)):
        print(f"{name}: tone in bin {tone}, largest spur {peak:.1f} dBc, spurs together "
              f"{total:.1f} dBc, median bin {floor:.1f} dBc")
    passed = largest >= args.required and summed >= args.required
    print(f"{'PASS' if passed else 'FAIL'} largest spur falls {largest:.2f} dB, summed spur power "
          f"{summed:.2f} dB, required {args.required:.1f} dB")
    return 0 if passed else 1


if __name__ == "__main__":
    sys.exit(main())
