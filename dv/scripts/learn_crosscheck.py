#!/usr/bin/env python3
"""Check the model's learned correction means against NumPy, from a learning dump."""

import argparse
import sys

import numpy as np

CORR_MIN = -4096
CORR_MAX = 4095


class DumpError(Exception):
    pass


def parse_ints(fields, line_number):
    try:
        return [int(field) for field in fields]
    except ValueError:
        raise DumpError(f"line {line_number}: expected integers") from None


def read_dump(path):
    gates = {}
    with open(path, encoding="ascii") as dump:
        lines = dump.read().splitlines()
    if not lines or lines[0].split() != ["eb-learn-dump", "1"]:
        raise DumpError("missing the header line 'eb-learn-dump 1'")

    for line_number, line in enumerate(lines[1:], start=2):
        fields = line.split()
        if not fields:
            continue
        kind = fields[0]
        if kind == "gate":
            if len(fields) != 10 or fields[2::2] != ["channel", "k", "length", "seq"]:
                raise DumpError(f"line {line_number}: malformed gate line")
            gate_id, channel, k, length, seq = parse_ints(fields[1::2], line_number)
            if gate_id in gates:
                raise DumpError(f"line {line_number}: gate {gate_id} starts twice")
            if not 0 <= k <= 12 or not 32 <= length <= 4096:
                raise DumpError(f"line {line_number}: k {k} or length {length} out of range")
            gates[gate_id] = {
                "channel": channel,
                "k": k,
                "length": length,
                "seq": seq,
                "orbits": [],
                "mean": None,
                "discard": None,
            }
            continue
        if len(fields) < 2:
            raise DumpError(f"line {line_number}: too short")
        gate_id = parse_ints(fields[1:2], line_number)[0]
        gate = gates.get(gate_id)
        if gate is None:
            raise DumpError(f"line {line_number}: gate {gate_id} was never started")
        if kind == "orbit":
            values = parse_ints(fields[2:], line_number)
            if len(values) != gate["length"] + 1 or values[0] != len(gate["orbits"]):
                raise DumpError(f"line {line_number}: orbit of gate {gate_id} out of order or wrong length")
            gate["orbits"].append(values[1:])
        elif kind == "mean":
            values = parse_ints(fields[2:], line_number)
            if len(values) != gate["length"] or gate["mean"] is not None:
                raise DumpError(f"line {line_number}: mean of gate {gate_id} repeated or wrong length")
            gate["mean"] = values
        elif kind == "discard":
            if len(fields) != 3:
                raise DumpError(f"line {line_number}: malformed discard line")
            gate["discard"] = fields[2]
        else:
            raise DumpError(f"line {line_number}: unknown record '{kind}'")
    return gates


def expected_mean(orbits, k):
    values = np.array(orbits, dtype=np.int64)
    if values.min() < CORR_MIN or values.max() > CORR_MAX:
        raise DumpError("a collected value lies outside the table range")
    total = values.sum(axis=0)
    if k == 0:
        return total
    return np.floor((total + 2 ** (k - 1)) / 2**k).astype(np.int64)


def check(gates):
    installs = 0
    failures = 0
    for gate_id, gate in sorted(gates.items()):
        if gate["mean"] is None:
            continue
        installs += 1
        k = gate["k"]
        if gate["discard"] is not None:
            print(f"gate {gate_id}: installed and also discarded ({gate['discard']})")
            failures += 1
            continue
        if len(gate["orbits"]) != 2**k:
            print(f"gate {gate_id}: {len(gate['orbits'])} orbits collected, expected {2**k}")
            failures += 1
            continue
        want = expected_mean(gate["orbits"], k)
        seen = np.array(gate["mean"], dtype=np.int64)
        wrong = np.flatnonzero(want != seen)
        if wrong.size:
            failures += 1
            first = wrong[0]
            print(
                f"gate {gate_id} (channel {gate['channel']}, k {k}): {wrong.size} of {gate['length']} "
                f"means differ, first at crossing {first}: model {seen[first]}, numpy {want[first]}"
            )
    discards = sum(1 for gate in gates.values() if gate["discard"] is not None)
    return installs, discards, failures


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("dump", help="learning dump written by the model (EB_LEARN_DUMP)")
    args = parser.parse_args()

    try:
        gates = read_dump(args.dump)
        installs, discards, failures = check(gates)
    except (OSError, UnicodeDecodeError, DumpError) as error:
        print(f"FAIL learn_crosscheck: cannot use {args.dump}: {error}")
        return 1

    if installs == 0:
        print(f"FAIL learn_crosscheck: no finished install in {args.dump} ({len(gates)} gates)")
        return 1
    if failures:
        print(f"FAIL learn_crosscheck: {failures} of {installs} installs differ from numpy")
        return 1
    print(f"PASS learn_crosscheck: {installs} installs match numpy ({len(gates)} gates, {discards} discarded)")
    return 0


if __name__ == "__main__":
    sys.exit(main())
