#!/usr/bin/env python3
"""Coarse histograms and expected zone sets for the zone decision testbench."""

import argparse
import os
import re
import sys

import numpy as np

ROOT = os.path.dirname(os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(__file__)))))
sys.path.insert(0, os.path.join(ROOT, "dv", "model"))
import clm_model  # noqa: E402

BINS = 768
WORDS = 96
BIN_MAX = 255


def build_zones(build):
    zones = 2
    with open(os.path.join(ROOT, "rtl", f"build_{build}.f")) as f:
        for line in f:
            m = re.search(r"CLM_ZONES=(\d+)", line)
            if m:
                zones = int(m.group(1))
    return zones


def spikes(points, width=1):
    h = np.zeros(BINS, dtype=np.int64)
    for pos, value in points:
        for i in range(width):
            if 0 <= pos + i < BINS:
                h[pos + i] = value
    return h


def directed():
    cases = []

    # Design review DR-2
    for box in range(1, 5):
        cases.append(("dr2_sep8", spikes([(14, 60), (17, 50), (23, 45)]), box, 0, 8))
        cases.append(("dr2_sep20", spikes([(100, 100), (115, 110), (130, 120)]), box, 0, 20))

    # Picks exactly S and 2S apart, on both sides of the leader
    for box in (1, 2):
        cases.append(("sep_left", spikes([(100, 30), (110, 40), (130, 50)]), box, 0, 10))
        cases.append(("sep_right", spikes([(100, 50), (110, 20), (120, 30)]), box, 0, 10))
        cases.append(("sep_chain", spikes([(200, 10), (210, 20), (220, 30), (230, 40), (240, 50)]), box, 0, 10))
        cases.append(("sep_chain_down", spikes([(200, 50), (210, 40), (220, 30), (230, 20), (240, 10)]), box, 0, 10))

    # Gate edges
    for box in range(1, 5):
        cases.append(("edges", spikes([(0, 90), (767, 80), (400, 70)]), box, 16, 8))
        cases.append(("edge_last", spikes([(767, 200)]), box, 16, 63))
    cases.append(("edge_first_wide", spikes([(0, 50)], width=4), 4, 0, 8))

    # Returns closer than the separation
    for sep in (8, 63):
        cases.append(("close", spikes([(300, 100), (300 + sep - 1, 99), (300 + sep, 98)]), 1, 0, sep))
        cases.append(("close_minus", spikes([(300, 100), (300 - sep, 100), (300 - sep + 1, 101)]), 2, 0, sep))

    # Empty, single count, flat
    cases.append(("empty", np.zeros(BINS, dtype=np.int64), 2, 0x30, 16))
    cases.append(("empty_k0", np.zeros(BINS, dtype=np.int64), 1, 0, 8))
    for box in range(1, 5):
        cases.append(("single", spikes([(333, 1)]), box, 0, 16))
        cases.append(("single_k", spikes([(333, 1)]), box, 0x30, 16))
    cases.append(("flat", np.full(BINS, 7, dtype=np.int64), 2, 0x30, 16))
    cases.append(("flat_full", np.full(BINS, BIN_MAX, dtype=np.int64), 4, 255, 63))

    # Equal peaks, ties go to the lower bin
    eq = np.zeros(BINS, dtype=np.int64)
    eq[5::40] = 50
    for sep in (8, 39, 40, 41, 63):
        cases.append(("equal", eq, 1, 0, sep))
    cases.append(("equal_plateau", spikes([(200, 40), (260, 40), (320, 40)], width=3), 2, 0, 30))

    # Threshold edges, large k
    for k in (0, 0x10, 0x30, 0xFF):
        h = np.full(BINS, 3, dtype=np.int64)
        h[100] = 40
        h[500] = 25
        h[640] = 12
        cases.append(("thresh", h, 3, k, 16))

    # Largest values everywhere for the budget
    rng = np.random.default_rng(7)
    h = np.full(BINS, BIN_MAX, dtype=np.int64)
    h[::2] = BIN_MAX - 1
    cases.append(("budget_comb", h, 4, 255, 8))
    h = rng.integers(BIN_MAX - 3, BIN_MAX + 1, size=BINS)
    cases.append(("budget_rand", h, 4, 255, 63))
    return cases


def random_hist(rng, kind, sep):
    if kind == "sparse":
        h = np.zeros(BINS, dtype=np.int64)
        n = rng.integers(1, 12)
        h[rng.integers(0, BINS, size=n)] = rng.integers(1, BIN_MAX + 1, size=n)
    elif kind == "dense":
        h = rng.integers(0, BIN_MAX + 1, size=BINS)
    elif kind == "flat":
        h = np.full(BINS, rng.integers(0, 40), dtype=np.int64) + rng.integers(0, 2, size=BINS)
    elif kind == "equal":
        h = np.zeros(BINS, dtype=np.int64)
        step = int(rng.integers(4, 70))
        h[int(rng.integers(0, step)) :: step] = rng.integers(1, BIN_MAX + 1)
    elif kind == "cluster":
        # Few values and tight spacing, so picks interact and tie
        h = np.zeros(BINS, dtype=np.int64)
        start = int(rng.integers(0, BINS))
        span = int(rng.integers(8, 200))
        n = int(rng.integers(2, 14))
        pos = np.clip(start + rng.integers(-span, span + 1, size=n), 0, BINS - 1)
        h[pos] = rng.choice([20, 30, 40, 41], size=n)
    elif kind == "spaced":
        # Spacings at and around S, where the separation rule decides
        h = np.zeros(BINS, dtype=np.int64)
        pos = int(rng.integers(0, 2 * sep))
        while pos < BINS:
            h[pos] = rng.choice([20, 30, 40, 41])
            pos += int(rng.choice([sep - 1, sep, sep, sep + 1, 2 * sep]))
    else:
        amb = rng.uniform(0.0, 20.0)
        h = rng.poisson(amb, size=BINS)
        for _ in range(rng.integers(1, 6)):
            pos = int(rng.integers(0, BINS))
            amp = rng.uniform(5, 200)
            for d in range(-3, 4):
                if 0 <= pos + d < BINS:
                    h[pos + d] += int(amp * np.exp(-0.5 * d * d))
    return np.clip(h, 0, BIN_MAX).astype(np.int64)


def random_cases(rng, count):
    kinds = ["sparse", "dense", "flat", "equal", "returns", "cluster", "cluster", "spaced", "spaced"]
    cases = []
    for i in range(count):
        kind = kinds[i % len(kinds)]
        box = int(rng.integers(1, 5))
        sep = int(rng.choice([8, 63, int(rng.integers(8, 64))]))
        k = int(rng.choice([0, 0xFF, int(rng.integers(0, 256))]))
        if kind in ("cluster", "spaced"):
            k = int(rng.integers(0, 32))
        cases.append((kind, random_hist(rng, kind, sep), box, k, sep))
    return cases


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--test", required=True)
    parser.add_argument("--build", required=True)
    parser.add_argument("--seed", type=int, required=True)
    parser.add_argument("--out", required=True)
    parser.add_argument("--count", type=int, default=200)
    args = parser.parse_args()

    zones = build_zones(args.build)
    rng = np.random.default_rng(args.seed)
    if args.test.endswith("random"):
        cases = random_cases(rng, args.count)
    else:
        cases = directed()

    os.makedirs(args.out, exist_ok=True)
    with open(os.path.join(args.out, "cases.txt"), "w") as f:
        f.write(f"count {len(cases)}\n")
        for name, hist, box, k, sep in cases:
            res = clm_model.zone_decision(hist, zones, box, k, sep)
            valid = sum(1 << z for z in range(zones) if res.valid[z])
            bases = " ".join(str(int(res.base[z]) if res.valid[z] else 0) for z in range(zones))
            f.write(f"case {name} {box} {k} {sep} {valid} {int(res.a8)} {bases}\n")
            for w in range(WORDS):
                word = 0
                for b in range(8):
                    word |= int(hist[8 * w + b]) << (8 * b)
                f.write(f"{word:016x}\n")


if __name__ == "__main__":
    main()
