#!/usr/bin/env python3
"""Interleaving spurs of coherent sine captures.

Each capture is a file of 65,536 little-endian unsigned 12.4 samples named
capture_BIN_on.u16 (corrected) or capture_BIN_off.u16 (correction off), the sine lying exactly
in FFT bin BIN. Every spur at k fs/16 +/- fin, k = 1 to 15, is measured against the sine.
"""
import argparse
import sys
from pathlib import Path

import numpy as np

SLOTS = 16
SAMPLES = 65536
SINES = 4
LIMIT_DBC = -60.0


def largest_spur(path, sine_bin):
    samples = np.fromfile(path, dtype="<u2").astype(np.float64) / 16.0
    size = samples.size
    spectrum = np.abs(np.fft.rfft(samples - samples.mean())) ** 2
    carrier = spectrum[sine_bin]
    worst = -np.inf
    for k in range(1, SLOTS):
        for image in (k * size // SLOTS - sine_bin, k * size // SLOTS + sine_bin):
            folded = image % size
            folded = min(folded, size - folded)
            if folded == sine_bin:
                continue
            worst = max(worst, 10 * np.log10(spectrum[folded] / carrier + 1e-30))
    return worst


def complete(path):
    return path.is_file() and path.stat().st_size == 2 * SAMPLES


def plant_figures(folder):
    rows = {}
    for path in sorted(Path(folder).glob("capture_*_on.u16")):
        sine_bin = int(path.stem.split("_")[1])
        off = path.with_name(f"capture_{sine_bin}_off.u16")
        if not (complete(path) and complete(off)):
            return {}
        rows[sine_bin] = (largest_spur(path, sine_bin), largest_spur(off, sine_bin))
    return rows if len(rows) == SINES else {}


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("folders", nargs="+", help="one folder of captures a plant")
    args = parser.parse_args()

    worst_on = []
    worst_off = []
    for folder in args.folders:
        rows = plant_figures(folder)
        if not rows:
            print(f"{folder}: captures missing or cut short")
            return 1
        text = " ".join(f"{b / 65536:.4f}fs {on:6.1f}/{off:6.1f}" for b, (on, off) in rows.items())
        print(f"{folder}: {text}")
        worst_on.append(max(on for on, _ in rows.values()))
        worst_off.append(max(off for _, off in rows.values()))

    worst_on = np.array(worst_on)
    worst_off = np.array(worst_off)
    print(f"plants {worst_on.size}: largest spur corrected worst {worst_on.max():.1f} dBc, "
          f"median {np.median(worst_on):.1f} dBc; correction off worst {worst_off.max():.1f} dBc, "
          f"median {np.median(worst_off):.1f} dBc; limit {LIMIT_DBC:.0f} dBc")
    failing = int((worst_on > LIMIT_DBC).sum())
    if failing:
        print(f"FAIL: {failing} of {worst_on.size} plants above {LIMIT_DBC:.0f} dBc")
        return 1
    print("PASS")
    return 0


if __name__ == "__main__":
    sys.exit(main())
