#!/usr/bin/env python3
"""Write the first key words of one limb row, computed with hashlib.shake_128."""

import argparse
import hashlib
import random


def key_words(seed, imm, q, row, lanes, count):
    # rows 2 g and 2 g + 1 share the stream of pair g, the odd row after L words
    pair = row // 2
    skip = (row % 2) * lanes
    message = b"".join(w.to_bytes(4, "little") for w in seed)
    message += imm.to_bytes(4, "little") + q.to_bytes(4, "little") + pair.to_bytes(2, "little")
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
                if len(words) == skip + count:
                    return words[skip:]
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
    words = key_words(seed, imm, q, row, args.lanes, count)
    with open(args.out, "w") as out:
        out.write(" ".join(str(v) for v in seed + [imm, q, row, count]) + "\n")
        out.write(" ".join(str(v) for v in words) + "\n")


if __name__ == "__main__":
    main()
