#!/usr/bin/env python3
"""Choose the telegram sync word by the distance rules of the air interface."""
import random
import sys

WIDTH = 32
PREAMBLE_BITS = 56
MIN_DISTANCE = 5
MAX_SELF_SHIFT = 16


def bits_of(word):
    return [(word >> (WIDTH - 1 - i)) & 1 for i in range(WIDTH)]


def junction_distance(bits):
    # Every window that starts inside the preamble of ones and ends inside the sync word
    worst = WIDTH
    for taken in range(WIDTH):
        window = [1] * (WIDTH - taken) + bits[:taken]
        worst = min(worst, sum(a != b for a, b in zip(window, bits)))
    return worst


def self_distance(bits):
    # The word against itself over the overlap, shifted either way
    worst = WIDTH
    for shift in range(1, MAX_SELF_SHIFT + 1):
        overlap = WIDTH - shift
        worst = min(worst, sum(bits[i] != bits[i + shift] for i in range(overlap)))
    return worst


def main():
    seed = int(sys.argv[1]) if len(sys.argv) > 1 else 1
    rng = random.Random(seed)
    best = None
    for trial in range(200000):
        word = rng.getrandbits(WIDTH)
        bits = bits_of(word)
        junction = junction_distance(bits)
        self_dist = self_distance(bits)
        score = min(junction, self_dist)
        if best is None or score > best[0] or (score == best[0] and junction + self_dist > best[1]):
            best = (score, junction + self_dist, word, junction, self_dist)
        if trial % 50000 == 0:
            print(f"trial {trial}: best so far 0x{best[2]:08X} junction {best[3]} self {best[4]}", file=sys.stderr)
    score, _, word, junction, self_dist = best
    if score < MIN_DISTANCE:
        print(f"no word reaches distance {MIN_DISTANCE}", file=sys.stderr)
        return 1
    print(f"sync word 0x{word:08X}: junction distance {junction}, self distance {self_dist}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
