#!/usr/bin/env python3
"""Coefficients of sets 1 to 3 for the efficiency tests with four sets, and their efficiency."""

import argparse
import itertools
import sys

import numpy as np

import bcid_study as study

TAP_TIMES = study.CROSSING_NS * (2 - np.arange(study.TAPS))
LARGEST_TAP = 511

# noise-free response after the pulse maximum, as a share of set 0's
TAIL_NS = np.arange(40.0, 261.0, 5.0)
TAIL_SHARE = 0.5

# trains of the tests: 26 filled crossings, 6 empty, limits 5, 11 and 17
TRAIN = 26
GAP = 6
LIMITS = (5, 11, 17)


def response(taps, time_ns):
    """Noise-free y per unit amplitude, time_ns after the pulse start at sample n."""
    taps = np.asarray(taps, dtype=float)
    return sum(taps[..., tap, None] * study.shape(time_ns + TAP_TIMES[tap]) for tap in range(study.TAPS))


def tail_share(taps, set0):
    share = response(taps, TAIL_NS) / response(set0, TAIL_NS)
    return share.min(axis=-1).squeeze(), share.max(axis=-1).squeeze()


def matched_taps(delta_ns):
    """Pulse samples at whole crossings around the instant delta_ns after the peak."""
    return study.shape(study.PEAKING_NS + TAP_TIMES + delta_ns)


def matched_delta():
    low, high = -6.0, 0.0
    for _ in range(80):
        middle = (low + high) / 2
        if study.switch_offset_ns(matched_taps(middle)) > 0:
            low = middle
        else:
            high = middle
    return (low + high) / 2


def constrained_optimum(set0, a0, a4_values):
    """a1, a3 and a4 for a2 at full scale and a0 given: the boundary in place, the tail kept,
    and the least spread.

    The boundary condition is linear, so a3 follows from a1 and a4, and we scan both.
    """
    gap, _, _ = study.boundary_terms()
    a1 = np.arange(-LARGEST_TAP, LARGEST_TAP + 1, 0.1)
    best = None
    for a4 in a4_values:
        a3 = -(gap[0] * a0 + gap[1] * a1 + gap[2] * LARGEST_TAP + gap[4] * a4) / gap[3]
        taps = np.stack([np.full_like(a1, a0), a1, np.full_like(a1, LARGEST_TAP), a3, np.full_like(a1, a4)])
        low, _ = tail_share(taps.T, set0)
        spread = np.where((np.abs(a3) <= LARGEST_TAP) & (low >= TAIL_SHARE), study.spread_ns(taps), np.inf)
        pick = int(np.argmin(spread))
        if best is None or spread[pick] < best[0]:
            best = (spread[pick], taps[:, pick])
    return best[1]


def integer_taps(continuous, free, set0, reach=4):
    """Integer taps within reach counts of the continuous ones that keep the tail: the boundary
    first, then the spread."""
    base = np.rint(continuous).astype(np.int64)
    best = None
    for step in itertools.product(range(-reach, reach + 1), repeat=len(free)):
        taps = base.copy()
        taps[free] += step
        if np.abs(taps).max() > LARGEST_TAP or tail_share(taps, set0)[0] < TAIL_SHARE:
            continue
        key = (abs(study.switch_offset_ns(taps)), study.spread_ns(taps))
        if best is None or key < best[0]:
            best = (key, taps)
    return best[1]


def tune(set0):
    """Sets 1 to 3: a matched filter, a three-tap filter and a bipolar filter."""
    delta = matched_delta()
    matched = matched_taps(delta)
    matched *= study.largest_response(set0) / study.largest_response(matched)
    print(f"matched filter: the pulse sampled {-delta:.2f} ns before its peak and at whole crossings from there")
    three = constrained_optimum(set0, 0, [0])
    bipolar = constrained_optimum(set0, -100, np.arange(-200.0, 0.0, 1.0))
    return [
        ("matched filter", integer_taps(matched, [0, 1, 2, 3], set0)),
        ("three-tap filter", integer_taps(three, [1, 3], set0)),
        ("bipolar filter", integer_taps(bipolar, [1, 3, 4], set0)),
    ]


def with_taps(settings, taps):
    trial = dict(settings)
    for tap in range(study.TAPS):
        trial[f"a{tap}"] = int(taps[tap])
    return trial


def populations(rng, settings, count, saturated):
    if saturated:
        amplitude = study.log_amplitudes(rng, count, 1.5 * study.SATURATION, 50 * study.SATURATION)
        return amplitude, study.tuned_phases(rng, count, settings)
    lowest = 10 * study.NOISE_SIGMA
    return study.uniform_amplitudes(rng, count, lowest, study.SATURATION), study.random_phases(rng, count)


def alone(settings, taps, seed, count):
    """PF-03 and PF-04 with one set on every crossing."""
    trial = with_taps(settings, taps)
    rng = np.random.default_rng(seed)
    figures = []
    for saturated in (False, True):
        amplitude, phase = populations(rng, trial, count, saturated)
        figures.append(study.run_figure("", rng, trial, amplitude, phase).efficiency)
    return figures


def train_sets():
    sets = []
    for index in range(TRAIN + GAP):
        position = index + 1 if index < TRAIN else 0
        limit = next((k + 1 for k, top in enumerate(LIMITS) if 1 <= position <= top), 0)
        sets.append(limit)
    return np.array(sets)


def in_trains(settings, sets, seed, count, saturated):
    """PF-03 or PF-04 with the four sets across the trains, scored as the top-level tests score.

    Away from set changes a pulse is right when its window holds one identification, in the
    crossing nearest its maximum. Next to a set change it is right when the window holds one
    identification, in the one crossing that the same pulse without noise gives.
    """
    rng = np.random.default_rng(seed)
    amplitude, phase = populations(rng, settings, count, saturated)
    spacing = 20 if saturated else 16
    t_max = study.RIGHT * study.CROSSING_NS + phase
    right = np.floor((t_max + study.CROSSING_NS / 2) / study.CROSSING_NS).astype(np.int64)
    sample_time = study.CROSSING_NS * np.arange(study.CROSSINGS)
    clean = amplitude[:, None] * study.shape(sample_time[None, :] - (t_max - study.PEAKING_NS)[:, None])
    noisy = clean + rng.normal(0.0, study.NOISE_SIGMA, clean.shape)
    pattern = train_sets()
    offset = rng.integers(0, pattern.size, count)
    crossing = np.arange(-3, study.CROSSINGS + 3)
    set_map = pattern[(offset[:, None] + crossing[None, :]) % pattern.size]
    taps = np.asarray(sets)[set_map]

    column = np.arange(study.CROSSINGS)[None, :]
    window = (column >= (right - 4)[:, None]) & (column <= (right + spacing - 5)[:, None])
    found = []
    for values in (noisy, clean):
        raw = np.clip(np.rint(study.PEDESTAL + values), 0, study.FULL_SCALE).astype(np.int64)
        found.append(study.identify(raw, settings, taps=taps)["id"] & window)
    ids, clean_ids = found

    rows = np.arange(count)
    crossing_sets = set_map[:, 3:-3]
    around = np.stack([crossing_sets[rows, right + k] for k in range(-2, 3)], axis=1)
    near = (around != around[:, :1]).any(axis=1)
    single = ids.sum(axis=1) == 1
    away_good = single & ids[rows, right]
    near_good = single & (clean_ids.sum(axis=1) == 1) & (ids.argmax(axis=1) == clean_ids.argmax(axis=1))
    good = np.where(near, near_good, away_good)
    by_set = [good[~near & (crossing_sets[rows, right] == k)].mean() for k in range(len(sets))]
    return good.mean(), good[~near].mean(), good[near].mean(), by_set


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--settings", default="dv/tests/cases/bcid_settings.txt")
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--pulses", type=int, default=200000, help="pulses per figure")
    args = parser.parse_args()

    settings = study.read_settings(args.settings)
    study.check_settings(settings)
    set0 = np.array([settings[f"a{tap}"] for tap in range(study.TAPS)])
    sets = [("set 0 (settings file)", set0)] + tune(set0)
    print(f"drop {settings['drop']}, peak threshold {settings['peak_thr']}, seed {args.seed}, "
          f"{args.pulses} pulses per figure")

    # each set alone
    print(f"\n{'set':26s} {'taps':>25s} {'offset':>9s} {'spread':>7s} {'gain':>6s} {'tail':>10s} "
          f"{'PF-03':>8s} {'PF-04':>8s}")
    passed = True
    for number, (name, taps) in enumerate(sets):
        unsat, sat = alone(settings, taps, args.seed, args.pulses)
        low, high = tail_share(taps, set0)
        passed &= unsat >= 0.995 and sat >= 0.99
        label = name if number == 0 else f"set {number} ({name})"
        print(
            f"{label:26s} {' '.join(f'{int(t):4d}' for t in taps):>25s} "
            f"{study.switch_offset_ns(taps) * 1000:6.1f} ps {study.spread_ns(taps):7.2f} "
            f"{study.largest_response(taps):6.1f} {low:4.2f}-{high:4.2f} {100 * unsat:7.3f}% {100 * sat:7.3f}%"
        )

    # the four sets across the trains
    print(f"\nfour sets across trains of {TRAIN} with gaps of {GAP}, limits {LIMITS}")
    for saturated, target in ((False, 0.995), (True, 0.99)):
        taps = [t for _, t in sets]
        total, away, near, by_set = in_trains(settings, taps, args.seed, args.pulses, saturated)
        passed &= total >= target
        print(
            f"{'PF-04' if saturated else 'PF-03'} {100 * total:.3f}%: away from set changes {100 * away:.3f}% "
            f"(sets " + " ".join(f"{100 * e:.3f}%" for e in by_set) + f"), next to one {100 * near:.3f}%"
        )
    print("PASS every figure meets its target" if passed else "FAIL a figure misses its target")
    return 0 if passed else 1


if __name__ == "__main__":
    sys.exit(main())
