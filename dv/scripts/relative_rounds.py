#!/usr/bin/env python3

import argparse
import sys

import numpy as np

LANES = 16
CODES = 4096
SPAN_LOW = 40.0
SPAN_HIGH = 4056.0


def plant_levels(gain):
    """Transition level k (between codes k-1 and k) of every lane, k = 1..4095."""
    k = np.arange(1, CODES)
    shape = np.sin(np.pi * (k - 2048) / 2048.0)
    lanes = np.arange(LANES)[:, None]
    return k[None, :] - 0.5 + gain[lanes[:, 0]][:, None] * shape[None, :]


def code_probabilities(levels):
    """Probability of each code for a uniform input over [SPAN_LOW, SPAN_HIGH]."""
    edges = np.concatenate(([-np.inf], levels, [np.inf]))
    low = np.clip(edges[:-1], SPAN_LOW, SPAN_HIGH)
    high = np.clip(edges[1:], SPAN_LOW, SPAN_HIGH)
    return np.maximum(high - low, 0.0) / (SPAN_HIGH - SPAN_LOW)


def expected_counts(prob, total):
    """Integer histogram with the given total, rounding the expected counts."""
    cumulative = np.round(np.cumsum(prob) / prob.sum() * total).astype(np.int64)
    return np.diff(np.concatenate(([0], cumulative)))


def corrected_probabilities(prob, table):
    """Code probabilities of a lane's corrected values rounded to the nearest code."""
    codes = np.clip((table.astype(np.int64) + 8) >> 4, 0, CODES - 1)
    return np.bincount(codes, weights=prob, minlength=CODES)


def build_table(h_t, h_r, current, tail=64):
    """Relative-mode entries of the numerics document, identity curve."""
    total = int(h_t.sum())
    c_t = np.cumsum(h_t)
    c_r = np.cumsum(h_r)
    c_t_before = np.concatenate(([0], c_t[:-1]))
    c_r_before = np.concatenate(([0], c_r[:-1]))
    tail_count = max(1, (total * tail) >> 16)
    in_low = np.nonzero(c_t_before >= tail_count)[0]
    in_high = np.nonzero(total - c_t >= tail_count)[0]
    k_lo, k_hi = int(in_low[0]), int(in_high[-1])
    ks = np.arange(k_lo, k_hi + 1)
    centre = 2 * c_t_before[ks] + h_t[ks]
    j = np.minimum(np.searchsorted(2 * c_r, centre, side="right"), CODES - 1)
    num = centre - 2 * c_r_before[j]
    fraction = np.where(h_r[j] > 0, (num << 19) // np.maximum(h_r[j], 1), 2**20 - 1)
    fraction = np.minimum(fraction, 2**20 - 1)
    value = 32 * j - 16 + (fraction >> 15)
    new = np.clip((value + 1) >> 1, 0, 65535)
    entries = current.astype(np.int64).copy()
    entries[ks] = new
    entries[:k_lo] = np.clip(current[:k_lo] + new[0] - current[k_lo], 0, 65535)
    entries[k_hi + 1:] = np.clip(current[k_hi + 1:] + new[-1] - current[k_hi], 0, 65535)
    return np.maximum.accumulate(entries)


def one_round(levels, tables, raw_reference, total, rng=None):
    prob = np.array([code_probabilities(levels[lane]) for lane in range(LANES)])
    for target in range(LANES):
        if raw_reference:
            reference_prob = prob.mean(axis=0)
        else:
            reference_prob = np.mean(
                [corrected_probabilities(prob[lane], tables[lane]) for lane in range(LANES)], axis=0)
        if rng is None:
            h_t = expected_counts(prob[target], total)
            h_r = expected_counts(reference_prob, total)
        else:
            h_t = rng.multinomial(total, prob[target] / prob[target].sum())
            h_r = rng.multinomial(total, reference_prob / reference_prob.sum())
        tables[target] = build_table(h_t, h_r, tables[target])
    return tables


def worst_spur(levels, tables, samples=65536, tone_bin=6007):
    """Worst interleaving spur relative to the carrier, dBc, with a NumPy FFT."""
    t = np.arange(samples)
    tone = 2047.5 + 1950.0 * np.sin(2 * np.pi * tone_bin * t / samples)
    lane = t % LANES
    codes = np.empty(samples, dtype=np.int64)
    for index in range(LANES):
        select = lane == index
        codes[select] = np.searchsorted(levels[index], tone[select], side="right")
    values = tables[lane, codes] / 16.0
    spectrum = np.abs(np.fft.rfft((values - values.mean()) * np.blackman(samples))) ** 2
    carrier = spectrum[tone_bin - 3:tone_bin + 4].sum()
    worst = -np.inf
    for harmonic in range(1, LANES):
        for sign in (-1, 1):
            spur = (harmonic * samples // LANES + sign * tone_bin) % samples
            spur = min(spur, samples - spur)
            if spur < 4 or abs(spur - tone_bin) < 4:
                continue
            worst = max(worst, 10 * np.log10(spectrum[spur - 3:spur + 4].sum() / carrier))
    return worst


def coherent_spur(levels, tables, noise, samples=65536, tone_bin=6007):
    """Worst interleaving spur of a coherently sampled tone with input noise, single FFT bins, dBc."""
    rng = np.random.default_rng(99)
    t = np.arange(samples)
    tone = 2047.5 + 1950.0 * np.sin(2 * np.pi * tone_bin * t / samples) + rng.normal(0, noise, samples)
    lane = t % LANES
    codes = np.empty(samples, dtype=np.int64)
    for index in range(LANES):
        select = lane == index
        codes[select] = np.searchsorted(levels[index], tone[select], side="right")
    values = tables[lane, codes] / 16.0
    spectrum = np.abs(np.fft.rfft(values - values.mean())) ** 2
    worst = -np.inf
    for harmonic in range(1, LANES):
        for sign in (-1, 1):
            spur = (harmonic * samples // LANES + sign * tone_bin) % samples
            spur = min(spur, samples - spur)
            if spur in (0, tone_bin):
                continue
            worst = max(worst, 10 * np.log10(spectrum[spur] / spectrum[tone_bin]))
    return worst


def random_plant(rng):
    k = np.arange(1, CODES)
    x = (k - 2048) / 2048.0
    levels = np.zeros((LANES, CODES - 1))
    for lane in range(LANES):
        bow = rng.uniform(-3.0, 3.0) * (1 - x * x)
        step = rng.uniform(-1.5, 1.5) * (k >= rng.integers(500, 3600))
        levels[lane] = k - 0.5 + np.clip(bow + step, -3.0, 3.0)
    return levels


def identity_tables():
    return np.tile(16 * np.arange(CODES, dtype=np.int64), (LANES, 1))


def case_spur():
    gain = 3.0 * np.sin(2 * np.pi * np.arange(LANES) / LANES)
    levels = plant_levels(gain)
    before = worst_spur(levels, identity_tables())
    results = {}
    for name, raw in (("raw reference", True), ("corrected reference", False)):
        tables = one_round(levels, identity_tables(), raw, 2**30)
        results[name] = before - worst_spur(levels, tables)
        print(f"spur: {name}: {before:.1f} dBc before, reduction {results[name]:.1f} dB")
    return results["raw reference"] >= 20.0


def case_drift(rounds):
    rng = np.random.default_rng(7)
    gain = rng.uniform(-3.0, 3.0, LANES)
    levels = plant_levels(gain)
    checkpoints = (rounds // 10, rounds)
    wander = {}
    for name, raw in (("raw reference", True), ("corrected reference", False)):
        tables = identity_tables()
        first = None
        wander[name] = []
        for number in range(1, rounds + 1):
            tables = one_round(levels, tables, raw, 2**24, rng)
            common = tables[:, 200:3896].mean(axis=0) / 16.0
            if first is None:
                first = common
            if number in checkpoints:
                wander[name].append(float(np.sqrt(np.mean((common - first) ** 2))))
        print(f"drift: {name}: common curve moved {wander[name][0]:.3f} LSB rms after "
              f"{checkpoints[0]} rounds, {wander[name][1]:.3f} after {checkpoints[1]}")
    # sampling noise of one round stays, and must not grow with the number of rounds
    early, late = wander["raw reference"]
    return late < 0.5 and late < 1.5 * early


def case_record(log2):
    passed = True
    for seed in (1, 2, 3):
        rng = np.random.default_rng(seed)
        levels = random_plant(rng)
        before = coherent_spur(levels, identity_tables(), 0.5)
        tables = one_round(levels, identity_tables(), True, 2**log2, rng)
        reduction = before - coherent_spur(levels, tables, 0.5)
        print(f"record: plant {seed}, 2^{log2} words: {before:.1f} dBc before, reduction {reduction:.1f} dB")
        passed = passed and reduction >= 20.0
    return passed


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("case", choices=["spur", "drift", "record"])
    parser.add_argument("--rounds", type=int, default=100)
    parser.add_argument("--log2", type=int, default=30)
    args = parser.parse_args()
    if args.case == "spur":
        passed = case_spur()
    elif args.case == "drift":
        passed = case_drift(args.rounds)
    else:
        passed = case_record(args.log2)
    print("PASS" if passed else "FAIL")
    return 0 if passed else 1


if __name__ == "__main__":
    sys.exit(main())
