#!/usr/bin/env python3
"""Writes the reset hash matrix and the hashes of random canonical keys for the model's self-test."""
import random
import sys

MASK = (1 << 64) - 1


def splitmix64(z):
    z = ((z ^ (z >> 30)) * 0xBF58476D1CE4E5B9) & MASK
    z = ((z ^ (z >> 27)) * 0x94D049BB133111EB) & MASK
    return z ^ (z >> 31)


def matrix():
    return [splitmix64((0x2545F4914F6CDD1D + 0x9E3779B97F4A7C15 * (i + 1)) & MASK) & 0x3FFFFF
            for i in range(313)]


def canonical(zone, family, protocol, src_addr, dst_addr, src_port, dst_port):
    swapped = (src_addr << 16 | src_port) > (dst_addr << 16 | dst_port)
    if swapped:
        src_addr, dst_addr, src_port, dst_port = dst_addr, src_addr, dst_port, src_port
    key = zone
    key = key << 1 | family
    key = key << 8 | protocol
    key = key << 128 | src_addr
    key = key << 128 | dst_addr
    key = key << 16 | src_port
    key = key << 16 | dst_port
    return key, swapped


def h3(key, words):
    value = 0
    for i in range(313):
        if key >> i & 1:
            value ^= words[i]
    return value


def main(path):
    rng = random.Random(7)
    words = matrix()
    with open(path, "w") as out:
        for word in words:
            out.write(f"m {word:06x}\n")
        for n in range(400):
            src = rng.getrandbits(128) if n % 2 else rng.getrandbits(32)
            dst = rng.getrandbits(128) if n % 2 else rng.getrandbits(32)
            if n % 7 == 0:
                dst = src
            fields = (rng.getrandbits(16), rng.getrandbits(1), rng.choice([1, 6, 17, 58, 132]),
                      src, dst, rng.getrandbits(16), rng.getrandbits(16))
            key, swapped = canonical(*fields)
            out.write("k %04x %x %02x %032x %032x %04x %04x %x %079x %06x\n"
                      % (fields + (int(swapped), key, h3(key, words))))


if __name__ == "__main__":
    main(sys.argv[1] if len(sys.argv) > 1 else "hash_vectors.txt")
