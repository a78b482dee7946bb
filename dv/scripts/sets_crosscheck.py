#!/usr/bin/env python3
"""Cross-check the model's train positions, sets and settled flags against the rules of the
interface specification, worked out here crossing by crossing."""

import argparse
import ctypes
import pathlib
import random
import subprocess
import sys

ROOT = pathlib.Path(__file__).resolve().parents[2]
MODEL = ROOT / "dv" / "model" / "eb_model.c"

A_COMMIT = 0x0004
A_ORBIT_LENGTH = 0x0040
A_SET_LIMITS = 0x0088
A_PATTERN = 0x1000
BCR = 0x1
DEFAULT_LENGTH = 3564


def build(build_dir):
    build_dir.mkdir(parents=True, exist_ok=True)
    library = build_dir / "libebmodel_sets.so"
    command = ["gcc", "-O2", "-std=c99", "-Wall", "-shared", "-fPIC", "-o", str(library), str(MODEL)]
    subprocess.run(command, check=True)
    lib = ctypes.CDLL(str(library))
    lib.eb_model_new.argtypes = [ctypes.c_int]
    lib.eb_model_new.restype = ctypes.c_void_p
    lib.eb_model_cycle.argtypes = [ctypes.c_void_p, ctypes.c_int, ctypes.c_int,
                                   ctypes.POINTER(ctypes.c_uint32)]
    lib.eb_model_write.argtypes = [ctypes.c_void_p, ctypes.c_uint32, ctypes.c_uint32,
                                   ctypes.c_uint32]
    lib.eb_model_message.argtypes = [ctypes.c_void_p]
    lib.eb_model_message.restype = ctypes.c_char_p
    for name in ("eb_model_seq",):
        getattr(lib, name).argtypes = [ctypes.c_void_p]
        getattr(lib, name).restype = ctypes.c_int64
    for name in ("eb_model_phase", "eb_model_crossing"):
        getattr(lib, name).argtypes = [ctypes.c_void_p]
        getattr(lib, name).restype = ctypes.c_int
    for name in ("eb_model_position_of", "eb_model_set_of", "eb_model_settled_of",
                 "eb_model_crossing_of"):
        getattr(lib, name).argtypes = [ctypes.c_void_p, ctypes.c_int64]
        getattr(lib, name).restype = ctypes.c_int
    return lib


def set_of(limits, position):
    if position < 1:
        return 0
    for k, limit in enumerate(limits, start=1):
        if position <= limit:
            return k
    return 0


class Config:
    def __init__(self):
        self.length = DEFAULT_LENGTH
        self.pattern = [0] * 4096
        self.limits = (0, 0, 0)

    def copy(self):
        c = Config()
        c.length, c.pattern, c.limits = self.length, list(self.pattern), self.limits
        return c


class Check:
    """Drives the model and follows the rules of the specification beside it."""

    def __init__(self, lib, rng, slices):
        self.lib = lib
        self.rng = rng
        self.model = lib.eb_model_new(slices)
        self.lanes = (ctypes.c_uint32 * 8)()
        self.cycle = 0
        self.failures = 0
        self.compared = 0
        self.seen = {"set": set(), "deep": 0, "wrap": 0, "unsettled": 0}
        self.seq = -1
        self.reset(4)

    def fail(self, text):
        self.failures += 1
        if self.failures <= 20:
            print("mismatch:", text)

    # one edge; strobes as sampled on it
    def edge(self, rst_n=1, strobes=0):
        self.lib.eb_model_cycle(self.model, rst_n, strobes, self.lanes)
        self.cycle += 1
        text = self.lib.eb_model_message(self.model).decode()
        if "mismatch" in text:
            self.fail("model reports: " + text.strip())
        seq = self.lib.eb_model_seq(self.model)
        if seq >= 0 and seq != self.seq:
            for s in range(self.seq + 1, seq + 1):
                self.crossing_started(s)
            self.seq = seq

    def reset(self, length):
        for _ in range(length):
            self.edge(rst_n=0)
        # crossings started before the reset reaches the units still follow the old state
        while self.lib.eb_model_seq(self.model) >= 0:
            self.edge()
        self.shadow = Config()
        self.active = Config()
        self.pending = False
        self.written = False
        self.realign_at = None
        self.synchronized = False
        self.position = 0
        self.settled = False
        self.seq = -1
        while self.seq < 0:
            self.edge()

    def write(self, addr, data):
        self.lib.eb_model_write(self.model, addr, data, 0xF)
        text = self.lib.eb_model_message(self.model).decode()
        if "mismatch" in text:
            self.fail("write of 0x%04x: %s" % (addr, text.strip()))

    def write_pattern(self, empty):
        for w in range((len(empty) + 31) // 32):
            value = 0
            for b in range(32):
                if 32 * w + b < len(empty) and empty[32 * w + b]:
                    value |= 1 << b
            self.write(A_PATTERN + 4 * w, value)
            self.shadow.pattern[32 * w:32 * w + 32] = [(value >> b) & 1 for b in range(32)]
        self.written = True

    def write_limits(self, limits):
        self.write(A_SET_LIMITS, limits[0] | (limits[1] << 8) | (limits[2] << 16))
        self.shadow.limits = tuple(limits)

    def write_length(self, length):
        self.write(A_ORBIT_LENGTH, length - 1)
        self.shadow.length = length

    def commit(self):
        self.write(A_COMMIT, 1)
        self.pending = True

    # the rules, for the crossing just started
    def crossing_started(self, seq):
        m = self.model
        crossing = self.lib.eb_model_crossing_of(m, seq)
        disruption = seq == 0 or self.realign_at == seq
        if crossing == 0 and self.pending:
            old = self.active
            self.active = self.shadow.copy()
            self.pending = False
            if old.length != self.active.length or self.written:
                disruption = True
            self.written = False
        empty = self.active.pattern[crossing]
        settled = not disruption and (self.settled or self.position in (0, 255))
        position = 0 if empty else min(255, self.position + 1)
        expected = (position, set_of(self.active.limits, position), int(settled))
        seen = (self.lib.eb_model_position_of(m, seq), self.lib.eb_model_set_of(m, seq),
                self.lib.eb_model_settled_of(m, seq))
        self.compared += 1
        if expected != seen:
            self.fail("crossing seq %d (crossing %d, empty %d): position, set, settled expected %s "
                      "seen %s" % (seq, crossing, empty, expected, seen))
        self.position, self.settled = position, settled
        self.seen["set"].add(expected[1])
        self.seen["deep"] += position == 255
        self.seen["wrap"] += crossing == 0 and position > 1
        self.seen["unsettled"] += not settled

    # timing
    def run_cycles(self, n):
        for _ in range(n):
            self.edge()

    def wait_phase(self, crossing, phase):
        while not (self.lib.eb_model_crossing(self.model) == crossing and
                   self.lib.eb_model_phase(self.model) == phase):
            self.edge()

    def run_orbits(self, n):
        for _ in range(n):
            self.wait_phase(0, 0)
            self.edge()

    def bcr(self, crossing=None):
        """BCR in phase 14 of the crossing given, or at once"""
        if crossing is not None:
            self.wait_phase(crossing, 13)
        self.edge(strobes=BCR)
        phase = self.lib.eb_model_phase(self.model)
        now = self.lib.eb_model_crossing(self.model)
        next_crossing = 0 if now + 1 == self.active.length else now + 1
        if not self.synchronized:
            realigns = not (phase == 14 and next_crossing == 0)
        else:
            realigns = phase == 14 and next_crossing != 0
        if realigns:
            self.realign_at = self.seq + 1
        self.synchronized = True
        self.edge()
        return realigns

    def mid_orbit(self):
        length = self.active.length
        self.wait_phase(length // 2, 3)


def random_pattern(rng, length):
    choice = rng.randrange(4)
    if choice == 0:
        return [0] * length
    if choice == 1:
        empty = [0] * length
        empty[rng.randrange(length)] = 1
        return empty
    empty = []
    while len(empty) < length:
        empty += [1] * rng.randint(1, 4) + [0] * rng.randint(1, length // 2)
    empty = empty[:length]
    if choice == 2:
        empty[0] = empty[1] = empty[-1] = empty[-2] = 0
        if not any(empty):
            empty[length // 2] = 1
    return empty


def random_limits(rng):
    a, b = rng.randint(1, 40), rng.randint(1, 40)
    return rng.choice([(0, 0, 0), (a, a, a), (a + 20, b, rng.randint(1, 255)),
                       (a, a + b, 255), (0, b, rng.randint(1, 255)), (rng.randint(200, 255), 254, 255)])


def scenario(check, rng, steps):
    length = rng.randint(40, 96)
    check.run_cycles(300)
    check.write_length(length)
    check.write_pattern(random_pattern(rng, length))
    check.write_limits(random_limits(rng))
    check.commit()
    check.run_cycles(rng.randint(0, 40))
    check.bcr()
    for _ in range(steps):
        check.run_orbits(rng.randint(1, 4))
        check.mid_orbit()
        action = rng.randrange(6)
        if action == 0:
            check.write_limits(random_limits(rng))
            check.commit()
        elif action == 1:
            check.write_pattern(random_pattern(rng, length))
            check.commit()
        elif action == 2:
            # the same pattern again is a pattern commit all the same
            check.write_pattern(check.shadow.pattern[:length])
            check.write_limits(random_limits(rng))
            check.commit()
        elif action == 3:
            check.bcr(rng.randrange(0, length - 1))
        elif action == 4:
            new_length = rng.randint(40, 96)
            check.write_length(new_length)
            check.commit()
            check.run_orbits(1)
            length = new_length
        else:
            check.run_orbits(300 // length + 1)
    check.run_orbits(2)


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--build-dir", type=pathlib.Path, default=ROOT / "build" / "sets_crosscheck")
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--runs", type=int, default=6)
    parser.add_argument("--steps", type=int, default=25)
    args = parser.parse_args()
    lib = build(args.build_dir)
    rng = random.Random(args.seed)
    check = Check(lib, rng, 4)
    for run in range(args.runs):
        if run:
            check.reset(rng.randint(1, 5))
        scenario(check, rng, args.steps)
    seen = check.seen
    print("%d crossings compared, sets used %s, %d at position 255, %d trains through crossing 0, "
          "%d unsettled" % (check.compared, sorted(seen["set"]), seen["deep"], seen["wrap"],
                            seen["unsettled"]))
    missing = []
    if seen["set"] != {0, 1, 2, 3}:
        missing.append("not every set used")
    if not seen["deep"] or not seen["wrap"] or not seen["unsettled"]:
        missing.append("no position 255, train through crossing 0 or unsettled crossing")
    if check.failures or missing:
        print("FAIL sets_crosscheck: %d mismatches %s" % (check.failures, " ".join(missing)))
        return 1
    print("PASS sets_crosscheck")
    return 0


if __name__ == "__main__":
    sys.exit(main())
