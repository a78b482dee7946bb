#!/usr/bin/env python3
"""Cross-check the reference model's filter and CRC against SciPy and binascii."""

import argparse
import binascii
import ctypes
import pathlib
import subprocess
import sys

import numpy as np

try:
    import scipy.signal
except ImportError:
    print("FAIL crosscheck: scipy is not installed")
    sys.exit(1)

ROOT = pathlib.Path(__file__).resolve().parents[2]
MODEL = ROOT / "dv" / "model" / "eb_model.c"


def build(build_dir):
    build_dir.mkdir(parents=True, exist_ok=True)
    library = build_dir / "libebmodel.so"
    command = ["gcc", "-O2", "-std=c99", "-Wall", "-shared", "-fPIC", "-o", str(library), str(MODEL)]
    subprocess.run(command, check=True)
    lib = ctypes.CDLL(str(library))
    lib.eb_model_fir.argtypes = [
        ctypes.POINTER(ctypes.c_int32),
        ctypes.c_int,
        ctypes.POINTER(ctypes.c_int32),
        ctypes.c_int,
        ctypes.POINTER(ctypes.c_int64),
        ctypes.POINTER(ctypes.c_int32),
    ]
    lib.eb_model_fir.restype = None
    lib.eb_model_crc16.argtypes = [ctypes.POINTER(ctypes.c_uint16), ctypes.c_int]
    lib.eb_model_crc16.restype = ctypes.c_uint16
    return lib


def pointer(array, ctype):
    return array.ctypes.data_as(ctypes.POINTER(ctype))


def check_fir(lib, rng, runs, length):
    failures = 0
    for run in range(runs):
        coef = rng.integers(-512, 512, size=5).astype(np.int32)
        drop = int(rng.integers(0, 16))
        # full-scale samples, then a stretch with masked (zero) samples
        d = rng.integers(-16383, 16384, size=length).astype(np.int32)
        d[length // 2 : length // 2 + 7] = 0
        sums = np.zeros(length, dtype=np.int64)
        y = np.zeros(length, dtype=np.int32)
        lib.eb_model_fir(pointer(coef, ctypes.c_int32), drop, pointer(d, ctypes.c_int32), length,
                         pointer(sums, ctypes.c_int64), pointer(y, ctypes.c_int32))

        # sums[i] is the window ending at d[i], which lfilter gives at index i
        reference = scipy.signal.lfilter(coef.astype(np.float64), [1.0], d.astype(np.float64))
        reference = np.rint(reference).astype(np.int64)
        expected_y = np.clip(np.floor_divide(reference, 1 << drop), 0, 65535)
        bad = np.nonzero((sums != reference) | (y != expected_y))[0]
        if bad.size:
            i = int(bad[0])
            print(f"mismatch fir run {run}: coef {coef.tolist()} drop {drop} at n={i}: "
                  f"d[n-4..n]={d[max(0, i - 4):i + 1].tolist()} "
                  f"expected sum {reference[i]} y {expected_y[i]} seen sum {sums[i]} y {y[i]}")
            failures += 1
    return failures


def check_crc(lib, rng, runs):
    failures = 0
    for run in range(runs):
        words = rng.integers(0, 1 << 16, size=14).astype(np.uint16)
        if run == 0:
            words[:] = 0
        if run == 1:
            words[:] = 0xFFFF
        seen = lib.eb_model_crc16(pointer(words, ctypes.c_uint16), 14)
        expected = binascii.crc_hqx(words.astype(">u2").tobytes(), 0xFFFF)
        if seen != expected:
            print(f"mismatch crc run {run}: words {[f'{w:04x}' for w in words]} "
                  f"expected {expected:04x} seen {seen:04x}")
            failures += 1
    return failures


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--build-dir", default=str(ROOT / "build" / "h8"))
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--runs", type=int, default=200)
    args = parser.parse_args()

    lib = build(pathlib.Path(args.build_dir))
    rng = np.random.default_rng(args.seed)
    fir_failures = check_fir(lib, rng, args.runs, 400)
    crc_failures = check_crc(lib, rng, 20 * args.runs)
    compared = f"{args.runs} filter runs, {20 * args.runs} frames"
    if fir_failures or crc_failures:
        print(f"FAIL crosscheck: {fir_failures} filter and {crc_failures} CRC mismatches ({compared})")
        sys.exit(1)
    print(f"PASS crosscheck ({compared})")


if __name__ == "__main__":
    main()
