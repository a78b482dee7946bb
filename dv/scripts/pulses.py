#!/usr/bin/env python3
"""Write the CR-RC^2 pulse table, the noise table and matched filter coefficients."""

import argparse
import pathlib

import numpy as np

CROSSING_NS = 25.0


def shape(time_ns, peaking_ns):
    """CR-RC^2 response normalized to 1 at its peak, zero before the start."""
    tau = peaking_ns / 2.0
    t = np.maximum(time_ns, 0.0)
    return (t / peaking_ns) ** 2 * np.exp(2.0 - t / tau)


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--out", required=True, help="build folder for the tables")
    parser.add_argument("--peaking", type=float, default=40.0, help="peaking time in ns")
    parser.add_argument("--steps-per-ns", type=int, default=4)
    parser.add_argument("--length-ns", type=float, default=300.0)
    parser.add_argument("--noise-entries", type=int, default=65536)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--coefficient-scale", type=int, default=127)
    args = parser.parse_args()

    out = pathlib.Path(args.out)
    out.mkdir(parents=True, exist_ok=True)

    # pulse table: entry i is the pulse i/steps ns after its start, peak 65536
    entries = int(args.length_ns * args.steps_per_ns)
    time = np.arange(entries) / args.steps_per_ns
    table = np.rint(shape(time, args.peaking) * 65536.0).astype(np.int64)
    (out / "pulse_shape.hex").write_text("".join(f"{v:08x}\n" for v in table))

    # unit Gaussian noise with 8 fraction bits, two's complement 16 bits
    rng = np.random.default_rng(args.seed)
    noise = np.clip(np.rint(rng.standard_normal(args.noise_entries) * 256.0), -32768, 32767)
    (out / "noise.hex").write_text("".join(f"{int(v) & 0xFFFF:04x}\n" for v in noise))

    # matched filter with the peak sample at the centre tap: a0 weighs d[n+2]
    offsets = np.array([2, 1, 0, -1, -2]) * CROSSING_NS
    taps = shape(args.peaking + offsets, args.peaking)
    coefficients = np.rint(taps / taps.max() * args.coefficient_scale).astype(int)
    gain = float(np.sum(coefficients * taps))
    drop = max(0, int(np.floor(np.log2(gain))) - 1)
    with open(out / "pulse_info.txt", "w") as info:
        info.write(f"peaking_ns {args.peaking}\n")
        info.write(f"steps_per_ns {args.steps_per_ns}\n")
        info.write(f"entries {entries}\n")
        info.write(f"noise_entries {args.noise_entries}\n")
        info.write("coefficients " + " ".join(str(c) for c in coefficients) + "\n")
        info.write(f"drop {drop}\n")
    (out / "coefficients.hex").write_text(
        "".join(f"{int(c) & 0x3FF:03x}\n" for c in coefficients) + f"{drop:03x}\n")
    print(f"pulse tables in {out}: {entries} shape entries, {args.noise_entries} noise entries, "
          f"coefficients {coefficients.tolist()} drop {drop}")


if __name__ == "__main__":
    main()
