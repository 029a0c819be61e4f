#!/usr/bin/env python3
"""Floating-point sine code-density levels against the built tables, and residual INL.

Reads the testbench's dumps: for each sub-ADC a line "lane L N", then 4,096 lines of code, target
bin, reference bin, built entry (12.4) and the plant's true lower transition level of that code at
its input (0 for code 0). Exits non-zero when a limit is missed.
"""

import argparse
import sys

import numpy as np

CODES = 4096
ENTRY_MAX = 65535 / 16.0


def read_dump(path):
    lanes = []
    with open(path) as dump:
        lines = dump.read().split("\n")
    row = 0
    while row < len(lines):
        fields = lines[row].split()
        row += 1
        if not fields:
            continue
        if fields[0] != "lane":
            raise ValueError(f"{path}:{row}: expected a lane header, found {lines[row - 1]!r}")
        table = np.array([line.split() for line in lines[row:row + CODES]], dtype=float)
        if table.shape != (CODES, 5) or not np.array_equal(table[:, 0], np.arange(CODES)):
            raise ValueError(f"{path}:{row}: lane {fields[1]} does not hold 4,096 codes")
        row += CODES
        lanes.append((int(fields[1]), int(fields[2]), table))
    return lanes


def sine_levels(target, reference, total):
    """Transition levels 0 to 4096 in LSB on the reference's endpoints, exact arithmetic."""
    below_t = np.cumsum(target)[:-1]
    below_r = np.cumsum(reference)[:-1]
    unit_t = -np.cos(np.pi * below_t / total)
    lower = -np.cos(np.pi * below_r[0] / total)
    upper = -np.cos(np.pi * below_r[-1] / total)
    levels = 0.5 + (CODES - 2) * (unit_t - lower) / (upper - lower)
    return np.concatenate(([levels[0] - 1.0], levels, [levels[-1] + 1.0]))


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("dumps", nargs="+")
    parser.add_argument("--inl", type=float, default=0.25, help="residual INL limit, LSB")
    parser.add_argument("--agree", type=float, default=1.0 / 16, help="model agreement, LSB")
    parser.add_argument("--outer", type=float, default=0.02, help="codes left out at each end")
    args = parser.parse_args()

    lanes = [lane for path in args.dumps for lane in read_dump(path)]
    if not lanes:
        print(f"FAIL no lanes in {' '.join(args.dumps)}")
        return 1
    skip = int(np.ceil(args.outer * CODES))
    measured = np.arange(skip, CODES - skip)
    failures = 0
    worst_inl = 0.0
    worst_agree = 0.0
    for lane, total, table in lanes:
        target, reference, entries, true_levels = table[:, 1], table[:, 2], table[:, 3] / 16, table[:, 4]
        if target.sum() != total or reference.sum() != total:
            print(f"FAIL lane {lane}: histogram sums {target.sum():.0f} and {reference.sum():.0f}, N {total}")
            failures += 1
            continue

        # floating-point model against the built entries over every code
        levels = sine_levels(target, reference, total)
        centres = np.clip((levels[:-1] + levels[1:]) / 2, 0.0, ENTRY_MAX)
        agree = np.abs(entries - centres)
        code = int(np.argmax(agree))

        # true centres placed on the table's scale through the lane's end levels
        true_centres = (true_levels[1:-1] + true_levels[2:]) / 2
        scale = (levels[CODES - 1] - levels[1]) / (true_levels[CODES - 1] - true_levels[1])
        placed = levels[1] + (true_centres - true_levels[1]) * scale
        residual = entries[1:-1] - placed
        inside = residual[measured - 1]
        inl = float(np.max(np.abs(inside)))
        inl_code = int(measured[np.argmax(np.abs(inside))])
        rms = float(np.sqrt(np.mean(inside ** 2)))

        worst_inl = max(worst_inl, inl)
        worst_agree = max(worst_agree, float(agree[code]))
        verdict = "ok"
        if agree[code] > args.agree or inl > args.inl:
            verdict = "FAIL"
            failures += 1
        print(f"{verdict} lane {lane:2d} N {total}: residual INL {inl:.3f} LSB at code {inl_code} "
              f"(rms {rms:.3f}), model {agree[code]:.4f} LSB from the table at code {code}")

    print(f"{len(lanes)} lanes: worst residual INL {worst_inl:.3f} LSB (limit {args.inl}) over codes "
          f"{skip} to {CODES - 1 - skip}, worst model disagreement {worst_agree:.4f} LSB "
          f"(limit {args.agree:.4f})")
    print("absolute levels " + ("FAIL" if failures else "PASS"))
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
