#!/usr/bin/env python3
"""Expected filter outputs for the FIR unit test, computed with scipy.signal.lfilter.

The stimulus file holds the crossing count, one line per channel with a0 to a4
and drop, then one line per crossing with a d and mask pair per channel. The
expected file holds one line per input crossing x with a y and m5 pair per
channel, where y is the output y[x-2] that the filter sends when d[x] arrives.
When the first line also holds the number 3, every sample carries the
bunch-position correction of its y as a third number, and every expected
output adds s, the shifted sum clamped to -4096..4095, as a third number.
With --write-stimulus the script writes a new stimulus file instead.
"""

import argparse
import sys

import numpy as np

CHANNELS = 15
TAPS = 5
Y_MAX = 65535
S_MIN = -4096
S_MAX = 4095


def read_stimulus(path):
    with open(path) as handle:
        header = [int(word) for word in handle.readline().split()]
        numbers = [int(word) for word in handle.read().split()]
    crossings = header[0]
    fields = header[1] if len(header) > 1 else 2
    if fields not in (2, 3):
        raise ValueError(f"{path}: {fields} fields per sample")
    position = 0
    coefficients = []
    for _ in range(CHANNELS):
        coefficients.append(numbers[position : position + TAPS + 1])
        position += TAPS + 1
    count = fields * CHANNELS * crossings
    samples = np.array(numbers[position : position + count], dtype=np.int64)
    if samples.size != count:
        raise ValueError(f"{path}: expected {crossings} crossings of samples")
    samples = samples.reshape(crossings, CHANNELS, fields)
    corr = samples[:, :, 2] if fields == 3 else None
    return coefficients, samples[:, :, 0], samples[:, :, 1], corr


def expected_outputs(coefficients, d, mask, corr=None):
    from scipy.signal import lfilter

    crossings = d.shape[0]
    y = np.zeros((crossings, CHANNELS), dtype=np.int64)
    m5 = np.zeros((crossings, CHANNELS), dtype=np.int64)
    s = np.zeros((crossings, CHANNELS), dtype=np.int64)
    for channel in range(CHANNELS):
        taps = coefficients[channel][:TAPS]
        drop = coefficients[channel][TAPS]
        # Sums stay below 2**27, so the float result is exact.
        total = np.rint(lfilter(taps, [1.0], d[:, channel].astype(np.float64))).astype(np.int64)
        shifted = total >> drop
        correction = corr[:, channel] if corr is not None else 0
        y[:, channel] = np.clip(shifted - correction, 0, Y_MAX)
        s[:, channel] = np.clip(shifted, S_MIN, S_MAX)
        padded = np.concatenate([np.zeros(TAPS - 1, dtype=np.int64), mask[:, channel]])
        for x in range(crossings):
            m5[x, channel] = int(padded[x : x + TAPS].any())
    return y, m5, s


def write_stimulus(path, crossings, seed, with_corr=False):
    rng = np.random.default_rng(seed)
    coefficients = []
    for channel in range(CHANNELS):
        taps = list(rng.integers(-512, 512, TAPS))
        drop = channel if channel < 14 else 15
        coefficients.append(taps + [drop])
    # full-scale coefficients and a shaping filter among the random sets
    coefficients[0] = [511, 511, 511, 511, 511, 0]
    coefficients[1] = [-512, -512, -512, -512, -512, 0]
    coefficients[2] = [-512, 511, -1, 1, 0, 3]
    coefficients[3] = [-60, 180, 400, 180, -60, 6]

    shape = np.array([0.25, 0.8, 1.0, 0.6, 0.2])
    d = rng.integers(-20, 21, (crossings, CHANNELS))
    for channel in range(CHANNELS):
        for start in np.flatnonzero(rng.random(crossings) < 0.08):
            amplitude = int(rng.choice([rng.integers(50, 500), rng.integers(500, 16384)]))
            sign = -1 if rng.random() < 0.15 else 1
            stop = min(crossings, start + len(shape))
            d[start:stop, channel] += (sign * amplitude * shape[: stop - start]).astype(np.int64)
    d = np.clip(d, -16383, 16383)
    mask = (rng.random((crossings, CHANNELS)) < 0.02).astype(np.int64)
    d[mask == 1] = 0

    # corrections: zero, small, anywhere, or at either end of the range
    size = (crossings, CHANNELS)
    kind = rng.integers(0, 5, size)
    small = rng.integers(-100, 101, size)
    anywhere = rng.integers(S_MIN, S_MAX + 1, size)
    conditions = [kind == 0, kind == 1, kind == 2, kind == 3]
    corr = np.select(conditions, [0, small, anywhere, S_MIN], S_MAX)

    with open(path, "w") as handle:
        handle.write(f"{crossings} 3\n" if with_corr else f"{crossings}\n")
        for line in coefficients:
            handle.write(" ".join(str(int(value)) for value in line) + "\n")
        for x in range(crossings):
            if with_corr:
                words = (f"{d[x, c]} {mask[x, c]} {corr[x, c]}" for c in range(CHANNELS))
            else:
                words = (f"{int(d[x, c])} {int(mask[x, c])}" for c in range(CHANNELS))
            handle.write(" ".join(words) + "\n")


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("stimulus")
    parser.add_argument("expected", nargs="?")
    parser.add_argument("--write-stimulus", action="store_true")
    parser.add_argument("--crossings", type=int, default=400)
    parser.add_argument("--seed", type=int, default=20260)
    parser.add_argument("--corr", action="store_true", help="write a correction with every sample")
    args = parser.parse_args()

    if args.write_stimulus:
        write_stimulus(args.stimulus, args.crossings, args.seed, args.corr)
        return 0

    if args.expected is None:
        parser.error("the expected file is required")
    try:
        import scipy.signal  # noqa: F401
    except ImportError:
        print("fir_vectors: scipy is not installed", file=sys.stderr)
        return 1

    coefficients, d, mask, corr = read_stimulus(args.stimulus)
    y, m5, s = expected_outputs(coefficients, d, mask, corr)
    with open(args.expected, "w") as handle:
        for x in range(d.shape[0]):
            if corr is not None:
                words = (f"{y[x, c]} {m5[x, c]} {s[x, c]}" for c in range(CHANNELS))
            else:
                words = (f"{int(y[x, c])} {int(m5[x, c])}" for c in range(CHANNELS))
            handle.write(" ".join(words) + "\n")
    return 0


if __name__ == "__main__":
    sys.exit(main())
