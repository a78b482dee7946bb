#!/usr/bin/env python3
"""Write CRC-16 test frames with expected values from binascii.crc_hqx."""

import argparse
import binascii
import pathlib
import random

FRAME_WORDS = 14


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--out", required=True, type=pathlib.Path)
    parser.add_argument("--frames", type=int, default=4000)
    parser.add_argument("--seed", type=int, default=1)
    args = parser.parse_args()

    rng = random.Random(args.seed)

    # edge frames, then random ones mostly of lane-frame length
    frames = [[0x0000], [0xFFFF], [0x0000] * FRAME_WORDS, [0xFFFF] * FRAME_WORDS, [1 << bit for bit in range(16)]]
    while len(frames) < args.frames:
        length = FRAME_WORDS if rng.random() < 0.5 else rng.randint(1, 32)
        frames.append([rng.getrandbits(16) for _ in range(length)])

    lines = []
    for words in frames:
        data = b"".join(word.to_bytes(2, "big") for word in words)
        crc = binascii.crc_hqx(data, 0xFFFF)
        lines.append(" ".join([f"{len(words):x}", f"{crc:04x}"] + [f"{word:04x}" for word in words]))

    args.out.parent.mkdir(parents=True, exist_ok=True)
    args.out.write_text("\n".join(lines) + "\n")


if __name__ == "__main__":
    main()
