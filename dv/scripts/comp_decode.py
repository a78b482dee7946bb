#!/usr/bin/env python3
"""Decode the compressed events of a dump and compare them with the model's uncompressed events."""

import argparse
import sys

VERBATIM = 15
MAX_OPTION = 13


class DecodeError(Exception):
    pass


class BitReader:
    def __init__(self, value, length):
        self.value = value
        self.length = length
        self.position = 0

    def take(self, width):
        if self.position + width > self.length:
            raise DecodeError(f"record runs past the last record beat at bit {self.position}")
        shift = self.length - self.position - width
        self.position += width
        return (self.value >> shift) & ((1 << width) - 1)


def rice_lengths(samples, result, zs):
    """Bit length of each option 0 to 13 and of verbatim, from the length rule of the interface."""
    window = len(samples)
    codes = [s & 0x3FFF for s in samples]
    flag = any(s & 0xC000 for s in samples)
    mapped = []
    for i in range(1, window):
        d = codes[i] - codes[i - 1]
        mapped.append(2 * d if d >= 0 else -2 * d - 1)
    lengths = {}
    for k in range(MAX_OPTION + 1):
        lengths[k] = (8 * zs + 4 + 1 + 2 * window * flag + 14 + sum((m >> k) + 1 + k for m in mapped)
                      + 1 + 16 * (result != 0))
    lengths[VERBATIM] = 8 * zs + 4 + 16 * (window + 1)
    return lengths


def decode_record(reader, window, zs):
    start = reader.position
    channel = reader.take(8) if zs else None
    option = reader.take(4)
    if option == 14:
        raise DecodeError(f"option 14 at bit {start}")
    if option == VERBATIM:
        words = [reader.take(16) for _ in range(window + 1)]
        return channel, option, words[:window], words[window], reader.position - start
    flag = reader.take(1)
    top = [reader.take(2) if flag else 0 for _ in range(window)]
    codes = [reader.take(14)]
    for _ in range(1, window):
        quotient = 0
        while reader.take(1) == 0:
            quotient += 1
        mapped = (quotient << option) | (reader.take(option) if option else 0)
        difference = mapped // 2 if mapped % 2 == 0 else -(mapped + 1) // 2
        code = codes[-1] + difference
        if not 0 <= code <= 0x3FFF:
            raise DecodeError(f"sample code {code} out of range in the record from bit {start}")
        codes.append(code)
    result = reader.take(16) if reader.take(1) else 0
    samples = [(t << 14) | c for t, c in zip(top, codes)]
    return channel, option, samples, result, reader.position - start


def decode_event(beats):
    """The uncompressed form of a compressed event, and notes on any rule it breaks."""
    problems = []
    header0, header1, trailer = beats[0], beats[1], beats[-1]
    if not (header1 >> 48) & 1:
        raise DecodeError("header bit 48 is clear")
    channels = header1 >> 56
    window = (header1 >> 53) & 7
    zs = (header1 >> 49) & 1
    records = (trailer >> 16) & 0xFF
    if trailer & 0xFFFF != len(beats):
        problems.append(f"trailer beat count {trailer & 0xFFFF}, event has {len(beats)} beats")

    body = beats[2:-1]
    stream = 0
    for beat in body:
        stream = (stream << 64) | beat
    reader = BitReader(stream, 64 * len(body))
    halfwords = []
    previous = -1
    for index in range(records):
        channel, option, samples, result, length = decode_record(reader, window, zs)
        if not zs:
            channel = index
        if channel <= previous or channel >= channels:
            raise DecodeError(f"record {index} has channel {channel} after {previous}")
        previous = channel
        lengths = rice_lengths(samples, result, zs)
        best = min(lengths.values())
        chosen = min(k for k, v in lengths.items() if v == best)
        if option != chosen or length != lengths[option]:
            problems.append(f"channel {channel}: option {option} in {length} bits, the rule gives "
                            f"option {chosen} in {best} bits")
        if zs:
            halfwords.append(channel)
        halfwords.extend(samples)
        halfwords.append(result)
    if not zs and records not in (0, channels):
        problems.append(f"{records} records without zero suppression, {channels} channels")

    used = reader.position
    padding = reader.length - used
    if padding >= 64:
        problems.append(f"{padding} bits after the last record, more than one beat")
    if padding and stream & ((1 << padding) - 1):
        problems.append("padding bits are not zero")

    while len(halfwords) % 4:
        halfwords.append(0)
    plain = [header0, header1 & ~(1 << 48)]
    for i in range(0, len(halfwords), 4):
        plain.append((halfwords[i] << 48) | (halfwords[i + 1] << 32) | (halfwords[i + 2] << 16)
                     | halfwords[i + 3])
    plain.append((trailer & ~0xFFFFFF) | (len(plain) + 1))
    return plain, records, used, problems


def read_dump(path):
    events = []
    with open(path, encoding="ascii") as dump:
        first = dump.readline().split()
        if first[:2] != ["eb-comp-dump", "1"]:
            raise ValueError(f"{path}: not a compressed-event dump")
        current = None
        for line in dump:
            fields = line.split()
            if not fields:
                continue
            if fields[0] == "event":
                current = {"number": int(fields[1]), "ecr": int(fields[2])}
                events.append(current)
            elif fields[0] in ("seen", "plain", "care") and current is not None:
                current[fields[0]] = [int(word, 16) for word in fields[1:]]
            else:
                raise ValueError(f"{path}: unexpected line {line.strip()!r}")
    return events


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("dump")
    parser.add_argument("--show", type=int, default=10, help="mismatches printed")
    args = parser.parse_args()

    try:
        events = read_dump(args.dump)
    except (OSError, ValueError) as error:
        print(f"FAIL comp_crosscheck: {error}")
        return 1

    mismatches = 0
    records_total = bits_total = beats_sent = beats_plain = 0

    def report(event, text):
        nonlocal mismatches
        if mismatches < args.show:
            print(f"mismatch: event {event['number']} ECR {event['ecr']}: {text}")
        mismatches += 1

    for event in events:
        if not {"seen", "plain", "care"} <= event.keys():
            report(event, "incomplete entry")
            continue
        try:
            plain, records, bits, problems = decode_event(event["seen"])
        except DecodeError as error:
            report(event, f"cannot be decoded: {error}")
            continue
        for problem in problems:
            report(event, problem)
        expected, care = event["plain"], event["care"]
        if len(plain) != len(expected):
            report(event, f"decodes to {len(plain)} beats, the model expects {len(expected)}")
            continue
        for index, (got, want, mask) in enumerate(zip(plain, expected, care)):
            if (got ^ want) & mask:
                report(event, f"uncompressed beat {index}: decoded {got:016x}, model {want:016x} "
                              f"(mask {mask:016x})")
                break
        records_total += records
        bits_total += bits
        beats_sent += len(event["seen"]) - 3
        beats_plain += len(plain) - 3

    print(f"{len(events)} compressed events, {records_total} records in {bits_total} bits, "
          f"{beats_sent} record beats against {beats_plain} uncompressed")
    if not events:
        print("FAIL comp_crosscheck: the dump holds no compressed event")
        return 1
    if mismatches:
        print(f"FAIL comp_crosscheck: {mismatches} mismatches")
        return 1
    print("PASS comp_crosscheck")
    return 0


if __name__ == "__main__":
    sys.exit(main())
