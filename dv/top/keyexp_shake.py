#!/usr/bin/env python3
import argparse
import hashlib

SEED = [0x243F6A88, 0x85A308D3, 0x13198A2E, 0x03707344,
        0xA4093822, 0x299F31D0, 0x082EFA98, 0xEC4E6C89]
KEY = 0x2B7E
DIGIT = 3
LIMB = 9
Q = (1 << 30) + 3
ROW = 1
WORDS = 8


def row_words(seed, key, digit, limb, q, row, lanes, count):
    message = b"".join(w.to_bytes(4, "little") for w in seed)
    message += key.to_bytes(2, "little") + bytes([digit, limb])
    message += q.to_bytes(4, "little") + (row // 2).to_bytes(2, "little")
    bits = q.bit_length() + 3
    limit = ((1 << bits) // q) * q
    skip = (row % 2) * lanes
    length = 64
    while True:
        stream = int.from_bytes(hashlib.shake_128(message).digest(length), "little")
        words = []
        position = 0
        while position + bits <= 8 * length and len(words) < skip + count:
            candidate = (stream >> position) & ((1 << bits) - 1)
            position += bits
            if candidate < limit:
                words.append(candidate % q)
        if len(words) == skip + count:
            return words[skip:]
        length *= 2


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--lanes", type=int, required=True)
    parser.add_argument("out")
    args = parser.parse_args()
    words = row_words(SEED, KEY, DIGIT, LIMB, Q, ROW, args.lanes, WORDS)
    with open(args.out, "w") as f:
        f.write(f"{Q:08x} {KEY:04x} {DIGIT:02x} {LIMB:02x} {ROW:04x}\n")
        f.write(" ".join(f"{w:08x}" for w in SEED) + "\n")
        f.write(" ".join(f"{w:08x}" for w in words) + "\n")


if __name__ == "__main__":
    main()
