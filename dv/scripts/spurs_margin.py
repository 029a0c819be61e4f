#!/usr/bin/env python3
"""Spur fall of one relative round on many random plants, by the bit-exact model."""

import argparse
import concurrent.futures
import pathlib
import statistics
import subprocess
import sys

import spurs


def run_plant(driver, directory, plant, record_log2, input_kind, extra):
    prefix = directory / f"plant{plant}"
    command = [str(driver), "--plant", str(plant), "--record-log2", str(record_log2),
               "--input", input_kind, "--prefix", str(prefix)] + extra
    result = subprocess.run(command, capture_output=True, text=True)
    (directory / f"plant{plant}.log").write_text(result.stdout + result.stderr)
    if result.returncode != 0:
        raise RuntimeError(f"plant {plant}: driver exit {result.returncode}, see {prefix}.log")
    return spurs.fall(f"{prefix}.before.txt", f"{prefix}.after.txt")


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("driver", type=pathlib.Path)
    parser.add_argument("directory", type=pathlib.Path)
    parser.add_argument("--plants", type=int, default=12)
    parser.add_argument("--record-log2", type=int, default=32)
    parser.add_argument("--input", default="uniform-probabilities")
    parser.add_argument("--jobs", type=int, default=2)
    parser.add_argument("--required", type=float, default=20.0)
    parser.add_argument("--reference", choices=("record", "round"), default="record",
                        help="round: one reference histogram for the whole round (a design alternative)")
    args = parser.parse_args()
    extra = ["--reference", "round"] if args.reference == "round" else []

    args.directory.mkdir(parents=True, exist_ok=True)
    plants = range(1, args.plants + 1)
    with concurrent.futures.ThreadPoolExecutor(args.jobs) as pool:
        jobs = [pool.submit(run_plant, args.driver, args.directory, plant, args.record_log2,
                            args.input, extra) for plant in plants]
        try:
            results = [job.result() for job in jobs]
        except (RuntimeError, OSError, ValueError) as error:
            print(f"FAIL {error}")
            return 1

    print(f"record 2^{args.record_log2}, input {args.input}, reference per {args.reference}")
    print("plant  before dBc  after dBc  largest falls  summed falls")
    for plant, (before, after, largest, summed) in zip(plants, results):
        print(f"{plant:5d}  {before[1]:10.1f}  {after[1]:9.1f}  {largest:13.1f}  {summed:12.1f}")
    largest = [result[2] for result in results]
    summed = [result[3] for result in results]
    print(f"largest spur falls: worst {min(largest):.2f} dB, median {statistics.median(largest):.1f} dB")
    print(f"summed spur power falls: worst {min(summed):.2f} dB, median {statistics.median(summed):.1f} dB")
    passed = min(largest) >= args.required and min(summed) >= args.required
    print(f"{'PASS' if passed else 'FAIL'} worst plant, required {args.required:.1f} dB on both")
    return 0 if passed else 1


if __name__ == "__main__":
    sys.exit(main())
