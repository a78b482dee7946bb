#!/usr/bin/env python3
"""Bunch-crossing identification efficiency of one channel, and the search for its settings."""

import argparse
import math
import pathlib
import sys
import time

import numpy as np

CROSSING_NS = 25.0
PEAKING_NS = 40.0
PEDESTAL = 100
NOISE_SIGMA = 2.0
FULL_SCALE = 16383
SATURATION = FULL_SCALE - PEDESTAL
Y_MAX = 65535
TAPS = 5

# record layout: the right crossing sits near RIGHT, far from both ends
CROSSINGS = 24
RIGHT = 8

# names and order of the settings file
SETTING_NAMES = (
    "a0",
    "a1",
    "a2",
    "a3",
    "a4",
    "drop",
    "peak_thr",
    "sat_code",
    "sat_low",
    "sat_high",
    "range_mid",
    "range_high",
    "veto",
    "decision_table",
    "pedestal",
    "sat_phase_ns",
    "sat_jitter_ns",
)

UNSAT_BINS_SIGMA = (10, 15, 20, 30, 50, 100, 300, 1000, 3000, SATURATION / NOISE_SIGMA)
SAT_BINS = (1.5, 2, 3, 5, 10, 20, 50)

# SAT_THR pairs tried by the search. It picks only the plain ones and shows
# the others for comparison. Fields of 8192 and up are negative only if the
# thresholds are sign-extended, and a low threshold of 0 leaves the choice to
# the sign of the pedestal noise in d[s-2].
SAT_THRESHOLD_CANDIDATES = (
    (8191, 8191, ""),
    (0, 8191, "noise"),
    (0, 4000, "noise"),
    (0, 0, "noise"),
    (16364, 2000, "signed"),
    (16364, 5000, "signed"),
)


def shape(time_ns):
    x = np.maximum(time_ns, 0.0) / PEAKING_NS
    return x * x * np.exp(2.0 - 2.0 * x)


def shape_slope(time_ns):
    x = np.maximum(time_ns, 0.0) / PEAKING_NS
    return np.where(time_ns > 0, 2.0 * x * (1.0 - x) * np.exp(2.0 - 2.0 * x) / PEAKING_NS, 0.0)


# settings file


def read_settings(path):
    settings = {}
    with open(path) as handle:
        for number, line in enumerate(handle, 1):
            words = line.split("#", 1)[0].split()
            if not words:
                continue
            if len(words) != 2 or words[0] not in SETTING_NAMES:
                raise ValueError(f"{path}:{number}: expected a known name and one value")
            settings[words[0]] = int(words[1], 0)
    missing = [name for name in SETTING_NAMES if name not in settings]
    if missing:
        raise ValueError(f"{path}: missing {' '.join(missing)}")
    return settings


def format_settings(settings):
    return "".join(f"{name} {settings[name]}\n" for name in SETTING_NAMES)


def check_settings(settings):
    for tap in range(TAPS):
        if not -512 <= settings[f"a{tap}"] <= 511:
            raise ValueError(f"a{tap} does not fit 10 signed bits")
    limits = {
        "drop": 15,
        "peak_thr": 65535,
        "sat_code": 16383,
        "sat_low": 16383,
        "sat_high": 16383,
        "range_mid": 65535,
        "range_high": 65535,
        "veto": 15,
        "decision_table": 0xFFFFFFFF,
        "pedestal": 16383,
    }
    for name, limit in limits.items():
        if not 0 <= settings[name] <= limit:
            raise ValueError(f"{name} is outside 0..{limit}")


def threshold_value(field, signed):
    # SAT_THR fields are 14 bits wide and compared with the signed d
    if signed and field >= 1 << 13:
        return field - (1 << 14)
    return field


# pulses


def make_pulses(rng, amplitude, phase_ns):
    """Raw samples of one isolated pulse per row, and the right crossing of each.

    The phase is the time of the pulse maximum after the sampling instant of
    crossing RIGHT, so a phase outside -12.5..12.5 ns moves the right crossing.
    """
    t_max = RIGHT * CROSSING_NS + phase_ns
    right = np.floor((t_max + CROSSING_NS / 2) / CROSSING_NS).astype(np.int64)
    start = t_max - PEAKING_NS
    sample_time = CROSSING_NS * np.arange(CROSSINGS)
    clean = amplitude[:, None] * shape(sample_time[None, :] - start[:, None])
    noise = rng.normal(0.0, NOISE_SIGMA, clean.shape)
    raw = np.clip(np.rint(PEDESTAL + clean + noise), 0, FULL_SCALE).astype(np.int64)
    return raw, right


# identification chain


def window_any(flags, reach):
    padded = np.pad(flags, ((0, 0), (reach, reach)))
    result = np.zeros_like(flags)
    for shift in range(2 * reach + 1):
        result |= padded[:, shift : shift + flags.shape[1]]
    return result


def identify(raw, settings, mask=None, signed_thresholds=True, taps=None):
    """Run one channel's identification chain over each row of raw samples.

    Histories before the first crossing of a row count as zero, like after reset.
    taps, if given, holds the coefficients of every output from y[-3] to
    y[crossings+2] of every row, shaped (rows, crossings + 6, TAPS), in place
    of a0 to a4 of the settings.
    """
    rows, crossings = raw.shape
    if mask is None:
        mask = np.zeros(raw.shape, dtype=bool)
    coefficients = [settings[f"a{tap}"] for tap in range(TAPS)]
    veto = settings["veto"]

    # pedestal
    d = np.where(mask, 0, raw - settings["pedestal"]).astype(np.int64)

    # filter, three extra crossings each side for the neighbour reads
    padded = np.pad(d, ((0, 0), (5, 5)))
    width = crossings + 6
    total = np.zeros((rows, width), dtype=np.int64)
    for tap, coefficient in enumerate(coefficients):
        if taps is not None:
            coefficient = taps[:, :, tap]
        total += coefficient * padded[:, 4 - tap : 4 - tap + width]
    y_wide = np.clip(total >> settings["drop"], 0, Y_MAX)
    y = y_wide[:, 3:-3]
    y_before = y_wide[:, 2:-4]
    y_after = y_wide[:, 4:-2]

    # identification mask
    mid = window_any(mask, 3)

    # peak finder
    peak = (y > y_before) & (y >= y_after) & (y >= settings["peak_thr"])

    # saturation
    low = threshold_value(settings["sat_low"], signed_thresholds)
    high = threshold_value(settings["sat_high"], signed_thresholds)
    satsample = (raw >= settings["sat_code"]) & ~mask
    sat = np.zeros((rows, crossings + 1), dtype=bool)
    counter = np.zeros(rows, dtype=np.int64)
    previous = np.zeros(rows, dtype=bool)
    zero = np.zeros(rows, dtype=np.int64)
    for n in range(crossings):
        start = satsample[:, n] & ~previous & (counter == 0)
        d_1 = d[:, n - 1] if n >= 1 else zero
        d_2 = d[:, n - 2] if n >= 2 else zero
        early = (d_1 > high) & (d_2 > low)
        sat[:, n] |= start & early
        sat[:, n + 1] |= start & ~early
        counter = np.where(start, veto, np.maximum(counter - 1, 0))
        previous = satsample[:, n]
    satpulse = window_any(satsample, 2)

    # decision
    energy_range = np.where(
        satpulse,
        3,
        np.where(y >= settings["range_high"], 2, np.where(y >= settings["range_mid"], 1, 0)),
    )
    index = (energy_range << 3) | (peak.astype(np.int64) << 2)
    index |= (sat[:, :-1].astype(np.int64) << 1) | sat[:, 1:].astype(np.int64)
    cand = (((settings["decision_table"] >> index) & 1) == 1) & ~mid

    # final veto
    ident = np.zeros((rows, crossings), dtype=bool)
    counter[:] = 0
    for n in range(crossings):
        ident[:, n] = cand[:, n] & (counter == 0)
        counter = np.where(ident[:, n], veto, np.maximum(counter - 1, 0))

    return {"y": y, "peak": peak, "sat": sat[:, :-1], "satpulse": satpulse, "mid": mid, "id": ident}


# scoring


def score(ident, right):
    rows = ident.shape[0]
    return (ident.sum(axis=1) == 1) & ident[np.arange(rows), right]


def assigned_text(row):
    crossings = np.flatnonzero(row)
    return ",".join(str(c) for c in crossings) if crossings.size else "none"


class Figure:
    def __init__(self, name, amplitude, phase, right, ident):
        self.name = name
        self.amplitude = amplitude
        self.phase = phase
        self.right = right
        self.ident = ident
        self.good = score(ident, right)

    @property
    def efficiency(self):
        return float(self.good.mean())

    def misses(self):
        return np.flatnonzero(~self.good)

    def error(self):
        n = self.good.size
        return math.sqrt(max(self.efficiency * (1 - self.efficiency), 1.0 / n) / n)


def run_figure(name, rng, settings, amplitude, phase, signed_thresholds=True):
    raw, right = make_pulses(rng, amplitude, phase)
    result = identify(raw, settings, signed_thresholds=signed_thresholds)
    return Figure(name, amplitude, phase, right, result["id"])


def uniform_amplitudes(rng, count, low, high):
    return rng.uniform(low, high, count)


def log_amplitudes(rng, count, low, high):
    return np.exp(rng.uniform(math.log(low), math.log(high), count))


def random_phases(rng, count):
    return rng.uniform(-CROSSING_NS / 2, CROSSING_NS / 2, count)


def tuned_phases(rng, count, settings):
    jitter = settings["sat_jitter_ns"]
    return settings["sat_phase_ns"] + rng.uniform(-jitter, jitter, count)


# study


def print_misses(figure, limit, unit, scale):
    misses = figure.misses()
    if misses.size == 0 or limit == 0:
        return
    print(f"  misses of {figure.name}: {misses.size}, the {min(limit, misses.size)} smallest:")
    print(f"    {'amplitude (' + unit + ')':>18} {'phase (ns)':>11} {'expected':>9} {'assigned':>9}")
    order = misses[np.argsort(figure.amplitude[misses])][:limit]
    for i in order:
        print(
            f"    {figure.amplitude[i] / scale:18.2f} {figure.phase[i]:11.2f} "
            f"{figure.right[i]:9d} {assigned_text(figure.ident[i]):>9}"
        )


def write_misses(handle, figure, unit, scale):
    handle.write(f"# {figure.name}: amplitude ({unit}), phase (ns), expected, assigned\n")
    for i in figure.misses():
        handle.write(
            f"{figure.amplitude[i] / scale:.3f} {figure.phase[i]:.3f} {figure.right[i]} "
            f"{assigned_text(figure.ident[i])}\n"
        )


def headline(figure, target=None):
    text = (
        f"{figure.name:40s} {100 * figure.efficiency:8.3f} % +- {100 * figure.error():.3f}"
        f"  ({figure.good.size - figure.misses().size}/{figure.good.size})"
    )
    if target is not None:
        verdict = "meets" if figure.efficiency >= target else "MISSES"
        text += f", {verdict} the {100 * target:.1f} % target"
    return text


def per_bin(rng, settings, edges, count, make_amplitude, phase, unit, scale, signed_thresholds):
    print(f"  {'bin (' + unit + ')':>20} {'efficiency':>11} {'misses':>7}")
    for low, high in zip(edges[:-1], edges[1:]):
        amplitude = make_amplitude(rng, count, low * scale, high * scale)
        figure = run_figure("bin", rng, settings, amplitude, phase(rng, count), signed_thresholds)
        print(f"  {low:9.1f} - {high:8.1f} {100 * figure.efficiency:9.3f} % {figure.misses().size:7d}")


def study(settings, seed, count, bin_count, miss_limit, misses_path, signed_thresholds):
    rng = np.random.default_rng(seed)
    sigma = NOISE_SIGMA
    figures = []

    print(f"unsaturated pulses, 10 sigma ({10 * sigma:.0f}) to saturation ({SATURATION}), random phase")
    unsat = run_figure(
        "PF-03 uniform amplitude, random phase",
        rng,
        settings,
        uniform_amplitudes(rng, count, 10 * sigma, SATURATION),
        random_phases(rng, count),
        signed_thresholds,
    )
    print(headline(unsat, 0.995))
    unsat_log = run_figure(
        "log-uniform amplitude, random phase",
        rng,
        settings,
        log_amplitudes(rng, count, 10 * sigma, SATURATION),
        random_phases(rng, count),
        signed_thresholds,
    )
    print(headline(unsat_log))
    per_bin(
        rng, settings, UNSAT_BINS_SIGMA, bin_count, uniform_amplitudes, random_phases, "sigma", sigma,
        signed_thresholds,
    )
    print_misses(unsat, miss_limit, "sigma", sigma)
    figures += [(unsat, "sigma", sigma), (unsat_log, "sigma", sigma)]

    print()
    print(
        f"saturated pulses, 1.5 to 50 times saturation, log-uniform, phase "
        f"{settings['sat_phase_ns']} ns +- {settings['sat_jitter_ns']} ns"
    )
    sat_tuned = run_figure(
        "PF-04 tuned phase with jitter",
        rng,
        settings,
        log_amplitudes(rng, count, 1.5 * SATURATION, 50 * SATURATION),
        tuned_phases(rng, count, settings),
        signed_thresholds,
    )
    print(headline(sat_tuned, 0.99))
    sat_random = run_figure(
        "saturated, random phase",
        rng,
        settings,
        log_amplitudes(rng, count, 1.5 * SATURATION, 50 * SATURATION),
        random_phases(rng, count),
        signed_thresholds,
    )
    print(headline(sat_random))
    print("  tuned phase per bin")
    per_bin(
        rng, settings, SAT_BINS, bin_count, log_amplitudes, lambda r, n: tuned_phases(r, n, settings),
        "x saturation", SATURATION, signed_thresholds,
    )
    print("  random phase per bin")
    per_bin(
        rng, settings, SAT_BINS, bin_count, log_amplitudes, random_phases, "x saturation", SATURATION,
        signed_thresholds,
    )
    print_misses(sat_tuned, miss_limit, "x saturation", SATURATION)
    figures += [(sat_tuned, "x saturation", SATURATION), (sat_random, "x saturation", SATURATION)]

    if misses_path:
        with open(misses_path, "w") as handle:
            for figure, unit, scale in figures:
                write_misses(handle, figure, unit, scale)
        print(f"\nevery miss listed in {misses_path}")
    return unsat.efficiency >= 0.995 and sat_tuned.efficiency >= 0.99


# search


def rising_time(level):
    """Time after the pulse start at which the shape first reaches level (0 to 1)."""
    early, late = 0.0, PEAKING_NS
    for _ in range(60):
        middle = (early + late) / 2
        if shape(middle) < level:
            early = middle
        else:
            late = middle
    return late


def filter_response(coefficients, tau):
    """Noise-free y[n] per unit amplitude, tau ns after the pulse start at sample n."""
    return sum(c * shape(tau + CROSSING_NS * (2 - tap)) for tap, c in enumerate(coefficients))


def filter_response_slope(coefficients, tau):
    return sum(c * shape_slope(tau + CROSSING_NS * (2 - tap)) for tap, c in enumerate(coefficients))


def boundary_terms():
    """Linear forms in the coefficients at the crossing boundary.

    The right crossing changes where the sampling instant lies 12.5 ns before
    the maximum, so y[n] and y[n+1] must be equal there. We return the gap
    y[n] - y[n+1] there, its slope against the phase, and the matrix that turns
    the coefficients into the weights of the gap on d[n-2] to d[n+3].
    """
    tau = PEAKING_NS - CROSSING_NS / 2
    offsets = CROSSING_NS * (2 - np.arange(TAPS))
    gap = shape(tau + offsets) - shape(tau + CROSSING_NS + offsets)
    slope = shape_slope(tau + offsets) - shape_slope(tau + CROSSING_NS + offsets)
    weights = np.zeros((TAPS + 1, TAPS))
    for row, k in enumerate(range(-2, 4)):
        if 0 <= 2 - k < TAPS:
            weights[row, 2 - k] += 1
        if 0 <= 3 - k < TAPS:
            weights[row, 3 - k] -= 1
    return gap, slope, weights


def spread_ns(coefficients):
    """Width in ns per unit amplitude over sigma of the noise-smeared crossing boundary."""
    _, slope, weights = boundary_terms()
    coefficients = np.asarray(coefficients, dtype=float)
    return np.linalg.norm(weights @ coefficients, axis=0) / np.abs(slope @ coefficients)


def switch_offset_ns(coefficients):
    """Phase error of the noise-free crossing boundary of a filter, in ns."""
    gap, slope, _ = boundary_terms()
    coefficients = np.asarray(coefficients, dtype=float)
    return (gap @ coefficients) / (slope @ coefficients)


def best_continuous_filter():
    """Coefficients with the narrowest boundary spread and no boundary offset."""
    gap, slope, weights = boundary_terms()
    _, _, vt = np.linalg.svd(gap[None, :])
    null = vt[1:].T
    quadratic = null.T @ weights.T @ weights @ null
    solution = null @ np.linalg.solve(quadratic, null.T @ slope)
    return solution / np.abs(solution).max()


def integer_filters(continuous, reach):
    base = np.rint(continuous * 511).astype(np.int64)
    steps = np.arange(-reach, reach + 1)
    grid = np.stack(np.meshgrid(*[steps] * TAPS, indexing="ij"), axis=0).reshape(TAPS, -1)
    candidates = np.clip(base[:, None] + grid, -512, 511)
    return candidates


def largest_response(coefficients):
    tau = np.linspace(0.0, 200.0, 4001)
    return float(filter_response(coefficients, tau).max())


def choose_filter(reach):
    continuous = best_continuous_filter()
    print(f"continuous optimum (largest tap 1): {np.round(continuous, 4).tolist()}")
    print(f"  boundary spread {spread_ns(continuous):.3f} ns for unit amplitude over sigma")
    candidates = integer_filters(continuous, reach)
    offset = np.abs(switch_offset_ns(candidates))
    spread = spread_ns(candidates)
    best = candidates[:, np.lexsort((spread, offset))[0]]
    print(
        f"integer taps {best.tolist()}: boundary offset {switch_offset_ns(best) * 1e6:.1f} fs, "
        f"spread {spread_ns(best):.3f} ns"
    )
    matched = shape(PEAKING_NS + CROSSING_NS * (2 - np.arange(TAPS)))
    for name, taps in (("raw sample", [0, 0, 1, 0, 0]), ("matched filter", matched)):
        print(
            f"  for comparison, {name}: offset {switch_offset_ns(taps):.3f} ns, "
            f"spread {spread_ns(taps):.3f} ns"
        )
    return best


def drop_for(coefficients):
    top = SATURATION * largest_response(coefficients)
    drop = 0
    while top / (1 << drop) > Y_MAX:
        drop += 1
    return drop


def noise_sigma_y(settings):
    coefficients = np.array([settings[f"a{tap}"] for tap in range(TAPS)], dtype=float)
    return NOISE_SIGMA * float(np.linalg.norm(coefficients)) / (1 << settings["drop"])


def search(seed, count):
    started = time.time()
    settings = {
        "sat_code": FULL_SCALE,
        "sat_low": 0,
        "sat_high": 0,
        "veto": 2,
        "decision_table": 0xCCF0F0F0,
        "pedestal": PEDESTAL,
        "sat_phase_ns": 0,
        "sat_jitter_ns": 5,
    }

    # filter
    print("filter")
    taps = choose_filter(reach=4)
    for tap in range(TAPS):
        settings[f"a{tap}"] = int(taps[tap])
    settings["drop"] = drop_for(taps)
    unit = largest_response(taps) / (1 << settings["drop"])
    settings["range_mid"] = int(round(unit * SATURATION / 16))
    settings["range_high"] = int(round(unit * SATURATION / 2))
    sigma_y = noise_sigma_y(settings)
    print(
        f"  drop {settings['drop']}, filter noise {sigma_y:.2f} counts, "
        f"10-sigma pulse {unit * 10 * NOISE_SIGMA:.1f} counts"
    )

    # peak threshold
    print("peak threshold (uniform, log-uniform and 10-15 sigma efficiency)")
    best = None
    for factor in (3.0, 3.5, 4.0, 4.5, 5.0, 5.5, 6.0, 7.0):
        settings["peak_thr"] = int(math.ceil(factor * sigma_y))
        rng = np.random.default_rng(seed)
        smallest = 10 * NOISE_SIGMA
        figures = [
            run_figure("", rng, settings, make(rng, count, smallest, top), random_phases(rng, count))
            for make, top in (
                (uniform_amplitudes, SATURATION),
                (log_amplitudes, SATURATION),
                (uniform_amplitudes, 1.5 * smallest),
            )
        ]
        uniform, logarithmic, lowest = figures
        print(
            f"  {settings['peak_thr']:4d} ({factor:.1f} sigma): {100 * uniform.efficiency:.3f} %  "
            f"{100 * logarithmic.efficiency:.3f} %  {100 * lowest.efficiency:.3f} %"
        )
        key = (round(logarithmic.efficiency, 4), uniform.efficiency)
        if best is None or key > best[0]:
            best = (key, settings["peak_thr"])
    settings["peak_thr"] = best[1]
    print(f"  chosen {settings['peak_thr']}")

    # saturation thresholds and phase
    print("saturation thresholds and sampling phase (tuned-phase efficiency in %)")
    latest = rising_time(1 / 1.5) - CROSSING_NS
    print(f"  d[s-2] is sampled {-latest:.1f} ns or more before the pulse start, so it only carries noise")
    phases = np.arange(-12, 13)
    print(f"  {'SAT_THR low/high':>24} " + " ".join(f"{p:5d}" for p in phases))
    best = None
    for low, high, note in SAT_THRESHOLD_CANDIDATES:
        settings["sat_low"], settings["sat_high"] = low, high
        row = []
        for phase in phases:
            settings["sat_phase_ns"] = int(phase)
            rng = np.random.default_rng(seed)
            amplitude = log_amplitudes(rng, count, 1.5 * SATURATION, 50 * SATURATION)
            figure = run_figure("", rng, settings, amplitude, tuned_phases(rng, count, settings))
            row.append(figure.efficiency)
            if not note and (best is None or figure.efficiency > best[0]):
                best = (figure.efficiency, low, high, int(phase))
        label = f"{threshold_value(low, True)}/{threshold_value(high, True)} {note}"
        print(f"  {label:>24} " + " ".join(f"{100 * e:5.1f}" for e in row))
    _, settings["sat_low"], settings["sat_high"], settings["sat_phase_ns"] = best

    # decision tables that also take the peak finder in the SAT range
    print(f"decision tables at {settings['sat_phase_ns']} ns (tuned-phase efficiency)")
    for table in (0xCCF0F0F0, 0xECF0F0F0, 0xFCF0F0F0, 0xF0F0F0F0):
        trial = dict(settings, decision_table=table)
        rng = np.random.default_rng(seed)
        amplitude = log_amplitudes(rng, count, 1.5 * SATURATION, 50 * SATURATION)
        figure = run_figure("", rng, trial, amplitude, tuned_phases(rng, count, trial))
        print(f"  {table:#010x}: {100 * figure.efficiency:.3f} %")
    print(f"search took {time.time() - started:.0f} s")
    return settings


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--settings", default="dv/tests/cases/bcid_settings.txt")
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--pulses", type=int, default=200000, help="pulses per headline figure")
    parser.add_argument("--bin-pulses", type=int, default=20000, help="pulses per amplitude bin")
    parser.add_argument("--list", type=int, default=15, help="misses printed per figure")
    parser.add_argument("--misses", help="file for the full list of misses")
    parser.add_argument(
        "--unsigned-thresholds",
        action="store_true",
        help="compare d with SAT_THR as unsigned 14-bit values instead of signed ones",
    )
    parser.add_argument("--search", action="store_true", help="search the settings instead")
    parser.add_argument("--write", help="with --search, write the settings found to this file")
    args = parser.parse_args()

    if args.search:
        settings = search(args.seed, 40000)
        text = format_settings(settings)
        print(text, end="")
        if args.write:
            pathlib.Path(args.write).write_text(text)
        return 0

    settings = read_settings(args.settings)
    check_settings(settings)
    print(f"settings from {args.settings}, seed {args.seed}")
    print(
        "  taps " + " ".join(str(settings[f"a{tap}"]) for tap in range(TAPS)) + f", drop {settings['drop']}, "
        f"peak threshold {settings['peak_thr']}, SAT_THR {settings['sat_low']}/{settings['sat_high']}, "
        f"veto {settings['veto']}, table {settings['decision_table']:#010x}"
    )
    print()
    started = time.time()
    signed = not args.unsigned_thresholds
    passed = study(settings, args.seed, args.pulses, args.bin_pulses, args.list, args.misses, signed)
    print(f"\nstudy took {time.time() - started:.1f} s")
    print("PASS both targets" if passed else "FAIL a target is missed")
    return 0 if passed else 1


if __name__ == "__main__":
    sys.exit(main())
