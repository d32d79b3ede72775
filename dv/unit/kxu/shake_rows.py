#!/usr/bin/env python3
"""Write the first key words of one row, computed with hashlib.shake_128."""

import argparse
import hashlib
import random


def key_words(seed, imm, q, row, count):
    message = b"".join(w.to_bytes(4, "little") for w in seed)
    message += imm.to_bytes(4, "little") + q.to_bytes(4, "little") + row.to_bytes(2, "little")
    width = q.bit_length() + 3
    limit = (1 << width) // q * q
    stream_bytes = 64
    while True:
        stream = int.from_bytes(hashlib.shake_128(message).digest(stream_bytes), "little")
        words = []
        for index in range(stream_bytes * 8 // width):
            candidate = (stream >> (index * width)) & ((1 << width) - 1)
            if candidate < limit:
                words.append(candidate % q)
                if len(words) == count:
                    return words
        stream_bytes *= 2


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--lanes", type=int, required=True)
    parser.add_argument("--out", required=True)
    args = parser.parse_args()

    generator = random.Random(202)
    seed = [generator.getrandbits(32) for _ in range(8)]
    imm = generator.getrandbits(32)
    q = (1 << 30) + 3
    row = args.lanes - 3
    count = min(args.lanes, 64)
    words = key_words(seed, imm, q, row, count)
    with open(args.out, "w") as out:
        out.write(" ".join(str(v) for v in seed + [imm, q, row, count]) + "\n")
        out.write(" ".join(str(v) for v in words) + "\n")


if __name__ == "__main__":
    main()
