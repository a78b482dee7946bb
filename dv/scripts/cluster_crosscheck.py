#!/usr/bin/env python3
"""Cross-check the model's trigger objects against a NumPy seed and window search."""

import argparse
import ctypes
import pathlib
import subprocess
import sys

import numpy as np

ROOT = pathlib.Path(__file__).resolve().parents[2]
MODEL = ROOT / "dv" / "model" / "eb_model.c"

ROWS = 15
SLOTS = 8
SATURATED = 4095
ET_SATURATED = 65535

# (column, row) offsets of the neighbours, split by element number
LOWER = [(-1, -1), (-1, 0), (-1, 1), (0, -1)]
HIGHER = [(1, -1), (1, 0), (1, 1), (0, 1)]
WINDOW = [(dc, dr) for dc in (-1, 0, 1) for dr in (-1, 0, 1)]


def build(build_dir):
    build_dir.mkdir(parents=True, exist_ok=True)
    library = build_dir / "libebmodel.so"
    command = ["gcc", "-O2", "-std=c99", "-Wall", "-shared", "-fPIC", "-o", str(library), str(MODEL)]
    subprocess.run(command, check=True)
    lib = ctypes.CDLL(str(library))
    lib.eb_model_objects.argtypes = [
        ctypes.c_int,
        ctypes.POINTER(ctypes.c_int),
        ctypes.c_int,
        ctypes.POINTER(ctypes.c_int),
        ctypes.POINTER(ctypes.c_uint32),
    ]
    lib.eb_model_objects.restype = ctypes.c_int
    return lib


def pointer(array, ctype):
    return array.ctypes.data_as(ctypes.POINTER(ctype))


def shifted(padded, dc, dr):
    """View of the padded maps moved so that [.., j, r] holds the element at (j + dc, r + dr)."""
    columns = padded.shape[1] - 2
    return padded[:, 1 + dc:1 + dc + columns, 1 + dr:1 + dr + ROWS]


def objects(maps, thresholds):
    """Seeds, cluster ETs and saturation bits of maps[m, column, row] under thresholds[m]."""
    padded = np.pad(maps.astype(np.int64), ((0, 0), (1, 1), (1, 1)))
    values = shifted(padded, 0, 0)
    seed = values > thresholds[:, None, None]
    for dc, dr in LOWER:
        seed &= values > shifted(padded, dc, dr)
    for dc, dr in HIGHER:
        seed &= values >= shifted(padded, dc, dr)
    window = [shifted(padded, dc, dr) for dc, dr in WINDOW]
    total = np.sum(window, axis=0)
    saturated = np.any(np.stack(window) == SATURATED, axis=0)
    et = np.where(saturated, ET_SATURATED, total)
    return seed, et, saturated


def expected_slots(seed, et, saturated):
    """Per map and column: the object count and the eight slot words in ascending row order."""
    words = np.zeros(seed.shape[:2] + (SLOTS,), dtype=np.uint32)
    packed = (np.arange(ROWS, dtype=np.uint32) << 17) | (saturated.astype(np.uint32) << 16) | \
        et.astype(np.uint32)
    count = seed.sum(axis=2)
    # a stable sort puts the seeds first and keeps their rows ascending
    order = np.argsort(~seed, axis=2, kind="stable")[:, :, :SLOTS]
    taken = np.take_along_axis(packed, order, axis=2)
    used = np.arange(SLOTS)[None, None, :] < count[:, :, None]
    words[used] = taken[used]
    return count, words


def run_model(lib, maps, thresholds):
    number, columns, _ = maps.shape
    counts = np.zeros((number, columns), dtype=np.int32)
    slots = np.zeros((number, columns, SLOTS), dtype=np.uint32)
    totals = np.zeros(number, dtype=np.int64)
    for m in range(number):
        elements = np.ascontiguousarray(maps[m].reshape(-1), dtype=np.int32)
        count = np.zeros(columns, dtype=np.int32)
        slot = np.zeros(columns * SLOTS, dtype=np.uint32)
        totals[m] = lib.eb_model_objects(columns, pointer(elements, ctypes.c_int), int(thresholds[m]),
                                         pointer(count, ctypes.c_int), pointer(slot, ctypes.c_uint32))
        counts[m] = count
        slots[m] = slot.reshape(columns, SLOTS)
    return counts, slots, totals


def random_maps(rng, number, columns):
    """Maps that make ties, plateaus, 0, 4095, T and T + 1 frequent."""
    thresholds = rng.integers(0, 4096, size=number)
    thresholds[rng.random(number) < 0.1] = 0
    thresholds[rng.random(number) < 0.05] = 4095
    thresholds[rng.random(number) < 0.1] = 4094
    maps = np.zeros((number, columns, ROWS), dtype=np.int64)
    for m in range(number):
        t = int(thresholds[m])
        palette = [0, SATURATED, t, min(t + 1, SATURATED), max(t - 1, 0)]
        palette += list(rng.integers(0, 4096, size=int(rng.integers(1, 5))))
        kind = m % 4
        if kind == 0:
            # a few values only: plateaus and ties everywhere
            chosen = rng.choice(palette, size=int(rng.integers(2, 5)), replace=False)
            maps[m] = rng.choice(chosen, size=(columns, ROWS))
        elif kind == 1:
            # the palette mixed with any value
            free = rng.integers(0, 4096, size=(columns, ROWS))
            picked = rng.choice(palette, size=(columns, ROWS))
            maps[m] = np.where(rng.random((columns, ROWS)) < 0.6, picked, free)
        elif kind == 2:
            # sparse peaks on a floor, like a quiet crossing
            floor = rng.integers(0, 3)
            maps[m] = rng.integers(0, 3, size=(columns, ROWS)) * floor
            peaks = rng.random((columns, ROWS)) < 0.25
            maps[m][peaks] = rng.choice(palette, size=int(peaks.sum()))
        else:
            # the densest maps: every second row of one column or of two columns apart
            maps[m] = rng.choice([0, 1, max(t - 1, 0)], size=(columns, ROWS))
            high = min(int(rng.choice([t + 1, SATURATED, t + 1 + int(rng.integers(0, 50))])), SATURATED)
            for j in range(0, columns, 2):
                maps[m][j, 0::2] = high
    return maps, thresholds


def worked_example():
    """The large-build example of the interface, T = 50."""
    grid = np.zeros((4, ROWS), dtype=np.int64)
    grid[0:2, 2:7] = 10
    grid[0, 3] = 100
    grid[0, 5] = 100
    grid[1, 4] = 100
    return grid


def payload_words(count, slots, flags=0):
    """Object-lane payload words 1 to 13 of one column."""
    bits = count << 204
    for i in range(SLOTS):
        bits |= int(slots[i]) << (183 - 21 * i)
    bits |= flags
    return [(bits >> (16 * (12 - w))) & 0xFFFF for w in range(13)]


def check_example(lib):
    failures = 0
    maps = worked_example()[None]
    thresholds = np.array([50])
    counts, slots, totals = run_model(lib, maps, thresholds)
    want_slots = [(3 << 17) | 240, (5 << 17) | 240]
    if counts[0].tolist() != [2, 0, 0, 0] or totals[0] != 2 or \
            slots[0, 0, :2].tolist() != want_slots or slots[0].sum() != sum(want_slots):
        print(f"mismatch worked example: expected counts [2, 0, 0, 0], column 0 slots "
              f"{[hex(s) for s in want_slots]}, seen counts {counts[0].tolist()} total {totals[0]} "
              f"slots {[[hex(int(s)) for s in column] for column in slots[0]]}")
        failures += 1
    words = payload_words(int(counts[0, 0]), slots[0, 0])
    want_words = [0x2300, 0x7828, 0x03C0] + [0] * 10
    if words != want_words:
        print(f"mismatch worked example payload: expected {[f'{w:04x}' for w in want_words]} "
              f"seen {[f'{w:04x}' for w in words]}")
        failures += 1
    seed, et, saturated = objects(maps, thresholds)
    count, mine = expected_slots(seed, et, saturated)
    if count[0].tolist() != [2, 0, 0, 0] or mine[0, 0, :2].tolist() != want_slots:
        print(f"mismatch worked example in NumPy: counts {count[0].tolist()} "
              f"slots {[hex(int(s)) for s in mine[0, 0]]}")
        failures += 1
    return failures


def check_random(lib, rng, number, columns):
    maps, thresholds = random_maps(rng, number, columns)
    counts, slots, totals = run_model(lib, maps, thresholds)
    seed, et, saturated = objects(maps, thresholds)
    want_counts, want_slots = expected_slots(seed, et, saturated)
    bad = np.nonzero(np.any(counts != want_counts, axis=1) |
                     np.any(slots != want_slots, axis=(1, 2)) |
                     (totals != want_counts.sum(axis=1)))[0]
    for m in bad[:5]:
        print(f"mismatch {columns}-column map {m}, T = {thresholds[m]}:")
        print("  elements (a line per column): " +
              " | ".join(" ".join(str(v) for v in column) for column in maps[m]))
        print(f"  expected counts {want_counts[m].tolist()} seen {counts[m].tolist()} "
              f"(returned total {totals[m]})")
        for j in range(columns):
            if np.any(slots[m, j] != want_slots[m, j]):
                print(f"  column {j}: expected {[hex(int(s)) for s in want_slots[m, j]]} "
                      f"seen {[hex(int(s)) for s in slots[m, j]]}")
    tally = {
        "objects": int(want_counts.sum()),
        "saturated": int((seed & saturated).sum()),
        "full columns": int((want_counts == SLOTS).sum()),
        "no seed at T": int(((maps == thresholds[:, None, None]) & ~seed).sum()),
        "seeds at T + 1": int(((maps == thresholds[:, None, None] + 1) & seed).sum()),
    }
    return len(bad), tally


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--build-dir", default=str(ROOT / "build" / "h8" / "cluster_crosscheck"))
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--maps", type=int, default=6000)
    args = parser.parse_args()

    lib = build(pathlib.Path(args.build_dir))
    rng = np.random.default_rng(args.seed)
    failed = min(check_example(lib), 1)
    passed = 1 - failed
    for columns in (1, 4):
        bad, tally = check_random(lib, rng, args.maps, columns)
        print(f"{columns} column(s): {args.maps} maps, " +
              ", ".join(f"{value} {name}" for name, value in tally.items()))
        failed += bad
        passed += args.maps - bad
    if failed:
        print(f"FAIL cluster_crosscheck: {passed} passed, {failed} failed")
        sys.exit(1)
    print(f"PASS cluster_crosscheck: {passed} passed, {failed} failed")


if __name__ == "__main__":
    main()
