#!/usr/bin/env python3
"""Cross-check the model's time estimate against the floating-point parabola vertex."""

import argparse
import ctypes
import pathlib
import subprocess
import sys

import numpy as np

ROOT = pathlib.Path(__file__).resolve().parents[2]
MODEL = ROOT / "dv" / "model" / "eb_model.c"
LIMIT = 8

# Examples table of the interface: a, b, c, N, D, t (None for untimed)
EXAMPLES = [
    (700, 1000, 700, 0, 600, 0),
    (600, 1000, 800, 200, 600, 1),
    (800, 1000, 600, -200, 600, -1),
    (604, 1000, 692, 88, 704, 1),
    (940, 1000, 740, -200, 320, -3),
    (540, 1000, 1140, 600, 320, 8),
    (100, 1000, 1600, 1500, 300, 8),
    (900, 800, 900, 0, -200, None),
]


def build(build_dir):
    build_dir.mkdir(parents=True, exist_ok=True)
    library = build_dir / "libebmodel.so"
    command = ["gcc", "-O2", "-std=c99", "-Wall", "-shared", "-fPIC", "-o", str(library), str(MODEL)]
    subprocess.run(command, check=True)
    lib = ctypes.CDLL(str(library))
    lib.eb_model_subtime.argtypes = [ctypes.c_int32, ctypes.c_int32, ctypes.c_int32,
                                     ctypes.POINTER(ctypes.c_int)]
    lib.eb_model_subtime.restype = ctypes.c_int
    return lib


def reference(a, b, c):
    """Vertex 4N/D in float64, rounded half away from zero and limited, or None for D <= 0."""
    a = np.asarray(a, dtype=np.int64)
    b = np.asarray(b, dtype=np.int64)
    c = np.asarray(c, dtype=np.int64)
    n = c - a
    d = 2 * b - a - c
    timed = d > 0
    vertex = np.where(timed, 4.0 * n / np.where(timed, d, 1).astype(np.float64), 0.0)
    rounded = np.sign(vertex) * np.floor(np.abs(vertex) + 0.5)
    t = np.clip(rounded, -LIMIT, LIMIT).astype(np.int64)
    return timed, np.where(timed, t, 0), vertex


class Tally:
    def __init__(self, name):
        self.name = name
        self.cases = 0
        self.timed = 0
        self.limited = 0
        self.failures = 0
        self.worst = 0.0

    def report(self):
        print(f"{self.name}: {self.cases} cases, {self.timed} with D > 0, {self.limited} limited, "
              f"largest |t - 4N/D| below the limit {self.worst:.6f}, {self.failures} mismatches")


def check(lib, a, b, c, tally, shown):
    timed, expected, vertex = reference(a, b, c)
    t = ctypes.c_int()
    for i in range(len(a)):
        got_timed = lib.eb_model_subtime(int(a[i]), int(b[i]), int(c[i]), ctypes.byref(t))
        tally.cases += 1
        if bool(got_timed) != bool(timed[i]) or t.value != int(expected[i]):
            tally.failures += 1
            if shown[0] < 20:
                shown[0] += 1
                print(f"mismatch {tally.name}: a={a[i]} b={b[i]} c={c[i]} 4N/D={vertex[i]:.6f} "
                      f"expected D>0={bool(timed[i])} t={int(expected[i])} "
                      f"seen D>0={bool(got_timed)} t={t.value}")
            continue
        if not timed[i]:
            continue
        tally.timed += 1
        if abs(vertex[i]) > LIMIT:
            tally.limited += 1
        else:
            tally.worst = max(tally.worst, abs(t.value - vertex[i]))


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--build-dir", type=pathlib.Path, default=ROOT / "build" / "subtime_crosscheck")
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--random", type=int, default=400000)
    parser.add_argument("--span", type=int, default=48)
    args = parser.parse_args()
    lib = build(args.build_dir)
    rng = np.random.default_rng(args.seed)
    shown = [0]
    tallies = []

    # the interface's examples, whose N, D and t are given
    examples = Tally("examples")
    t = ctypes.c_int()
    for a, b, c, n, d, expected in EXAMPLES:
        if c - a != n or 2 * b - a - c != d:
            print(f"mismatch examples: a={a} b={b} c={c} gives N={c - a} D={2 * b - a - c}, "
                  f"table N={n} D={d}")
            examples.failures += 1
        got_timed = lib.eb_model_subtime(a, b, c, ctypes.byref(t))
        seen = t.value if got_timed else None
        if seen != expected:
            print(f"mismatch examples: a={a} b={b} c={c} table t={expected} seen t={seen}")
            examples.failures += 1
    check(lib, *[np.array([e[i] for e in EXAMPLES]) for i in range(3)], examples, shown)
    tallies.append(examples)

    # every a, b, c of a small range
    sweep = Tally(f"sweep 0..{args.span - 1}")
    grid = np.arange(args.span)
    a, b, c = (x.ravel() for x in np.meshgrid(grid, grid, grid, indexing="ij"))
    check(lib, a, b, c, sweep, shown)
    tallies.append(sweep)

    # 16-bit values, uniform and with b on top as around a pulse peak
    uniform = Tally("random 16-bit")
    a, b, c = (rng.integers(0, 65536, size=args.random) for _ in range(3))
    check(lib, a, b, c, uniform, shown)
    tallies.append(uniform)

    peaked = Tally("random 16-bit peaks")
    b = rng.integers(1, 65535, size=args.random)
    a = b - rng.integers(0, 4096, size=args.random)
    c = b - rng.integers(0, 4096, size=args.random)
    a, c = np.clip(a, 0, 65535), np.clip(c, 0, 65535)
    check(lib, a, b, c, peaked, shown)
    tallies.append(peaked)

    # halves and the limit, where the rounding rule decides: 4N/D = k/2 for every k to 18
    halves = Tally("halves")
    rows = []
    for d in range(2, 4000, 2):
        for k in range(-18, 19):
            if (k * d) % 8:
                continue
            n = k * d // 8
            for a0 in (0, 1000, 30000):
                a1, c1 = a0, a0 + n
                if (d + a1 + c1) % 2 or not 0 <= c1 <= 65535:
                    continue
                b1 = (d + a1 + c1) // 2
                if 0 <= b1 <= 65535:
                    rows.append((a1, b1, c1))
    rows = np.array(rows)
    check(lib, rows[:, 0], rows[:, 1], rows[:, 2], halves, shown)
    tallies.append(halves)

    failures = 0
    for tally in tallies:
        tally.report()
        failures += tally.failures
        if tally.worst > 0.5:
            print(f"mismatch {tally.name}: |t - 4N/D| reaches {tally.worst:.6f} below the limit")
            failures += 1
    if failures:
        print(f"FAIL subtime_crosscheck: {failures} mismatches")
        sys.exit(1)
    print(f"PASS subtime_crosscheck: {sum(t.cases for t in tallies)} cases")


if __name__ == "__main__":
    main()
