#!/usr/bin/env python3
"""Gate beats and expected accepts for the coincidence unit testbench."""

import argparse
import os
import sys

import numpy as np

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "..", "model"))
import clm_model  # noqa: E402

BUILDS = {
    "default": (16, 32),
    "ch1": (16, 32),
    "ch4": (16, 32),
    "ch32": (16, 32),
    "spads4": (4, 32),
    "spads12": (12, 32),
    "win8": (16, 8),
    "zones1": (16, 32),
    "zones3": (16, 32),
    "rows1": (16, 32),
}

GATE_BINS = 6144
SUB = 8


def empty(spads):
    return np.zeros((spads, GATE_BINS), dtype=bool)


def random_hits(rng, spads, density):
    return rng.random((spads, GATE_BINS)) < density


def add_returns(rng, hits, count, width_lo, width_hi, prob):
    spads = hits.shape[0]
    for _ in range(count):
        width = int(rng.integers(width_lo, width_hi + 1))
        start = int(rng.integers(0, GATE_BINS - width))
        hits[:, start:start + width] |= rng.random((spads, width)) < prob


def gate(hits, n, window, holdoff, gap=2, clear_before=0, clear_mid=-1, confirm=None):
    return {
        "hits": hits,
        "confirm": confirm,
        "n": n,
        "window": window,
        "holdoff": holdoff,
        "gap": gap,
        "clear_before": clear_before,
        "clear_mid": clear_mid,
    }


def straddle(rng, spads, win_max):
    gates = []
    for window in sorted({2, 3, 4, 5, 8, win_max}):
        if window > win_max:
            continue
        hits = empty(spads)
        # Pairs of hits on both sides of a cycle edge, one pair per 64 bins
        for base in range(64, GATE_BINS - 64, 64):
            edge = base + SUB
            before = int(rng.integers(1, window))
            hits[0, edge - before] = True
            hits[1 % spads, edge + int(rng.integers(0, window - before))] = True
            if spads > 2:
                hits[2, edge + int(rng.integers(0, 3))] = True
        gates.append(gate(hits, min(2, spads), window, 8, gap=int(rng.integers(0, 3))))
        gates.append(gate(hits, min(3, spads), window, int(rng.integers(8, 33)), gap=0))
    return gates


def dr1(rng, spads, win_max):
    hits = empty(spads)
    hits[int(rng.integers(0, spads)), 100] = True
    gates = [gate(hits, 1, win_max, 8)]
    # Same idea at every sub-phase and across a cycle edge
    hits = empty(spads)
    for k in range(SUB):
        hits[k % spads, 1000 + 200 * k + k] = True
    gates.append(gate(hits, 1, win_max, 8, gap=0))
    return gates


def wide(rng, spads, win_max):
    gates = []
    for holdoff in (8, 13, 32):
        hits = random_hits(rng, spads, 0.002)
        add_returns(rng, hits, 12, 40, 160, 0.6)
        window = int(rng.integers(2, win_max + 1))
        gates.append(gate(hits, max(1, spads // 3), window, holdoff, gap=1))
    return gates


def extremes(rng, spads, win_max):
    gates = []
    for n in (1, spads):
        for density in (0.01, 0.2, 0.7):
            hits = random_hits(rng, spads, density)
            window = int(rng.integers(2, win_max + 1))
            holdoff = int(rng.integers(8, 33))
            gates.append(gate(hits, n, window, holdoff, gap=int(rng.integers(0, 4))))
    return gates


def sunlight(rng, spads, win_max):
    hits = np.ones((spads, GATE_BINS), dtype=bool)
    gates = [gate(hits, spads, 2, 8, gap=0), gate(hits, 1, win_max, 8, gap=0)]
    for holdoff in (9, 15, 16, 17, 31, 32):
        gates.append(gate(hits, int(rng.integers(1, spads + 1)), int(rng.integers(2, win_max + 1)), holdoff, gap=0))
    return gates


def random_mix(rng, spads, win_max):
    gates = []
    for index in range(12):
        # Settings hold for three gates, so gates also run back to back
        if index % 3 == 0:
            n = int(rng.integers(1, spads + 1))
            window = int(rng.integers(2, win_max + 1))
            holdoff = int(rng.integers(8, 33))
        density = float(rng.choice([0.0005, 0.005, 0.02, 0.08, 0.25, 0.5]))
        hits = random_hits(rng, spads, density)
        if rng.random() < 0.5:
            add_returns(rng, hits, int(rng.integers(1, 6)), 4, 80, 0.5)
        gates.append(
            gate(
                hits,
                n,
                window,
                holdoff,
                gap=int(rng.integers(0, 3)),
                clear_before=int(index == 4),
                clear_mid=int(rng.integers(1, 700)) if index == 7 else -1,
            ))
    return gates


def coinc_confirmed(hits, n, window, holdoff, confirm):
    """Accepts of one gate with the own-hit and confirmation terms.

    Only an accept moves the last accept and the spent boundary, so the
    positions that have a hit and are confirmed are the only ones to visit.
    """
    index = np.arange(GATE_BINS)
    latest = np.maximum.accumulate(np.where(hits, index, -1), axis=1)
    accepts = []
    last = None
    spent = -1
    for g in np.flatnonzero(hits.any(axis=0) & confirm):
        if last is not None and g < last + holdoff:
            continue
        low = max(g - window + 1, spent + 1)
        if np.count_nonzero(latest[:, g] >= low) >= n:
            accepts.append(int(g))
            last = g
            spent = g + holdoff - 1
    return accepts


def confirm_pattern(rng, kind):
    if kind == "all":
        return np.ones(GATE_BINS, dtype=bool)
    if kind == "none":
        return np.zeros(GATE_BINS, dtype=bool)
    if kind == "bins":
        return rng.random(GATE_BINS) < float(rng.choice([0.1, 0.5, 0.9]))
    if kind == "runs":
        confirm = np.zeros(GATE_BINS, dtype=bool)
        position = 0
        state = bool(rng.integers(0, 2))
        while position < GATE_BINS:
            length = int(rng.integers(1, 40))
            confirm[position:position + length] = state
            position += length
            state = not state
        return confirm
    # Neighbour flags widened by a reach of 0 to 8 bins, as the spatial stage gives them
    reach = int(rng.integers(0, 9))
    flags = rng.random(GATE_BINS) < float(rng.choice([0.002, 0.01, 0.05]))
    confirm = flags.copy()
    for shift in range(1, reach + 1):
        confirm[shift:] |= flags[:-shift]
        confirm[:-shift] |= flags[shift:]
    return confirm


def confirm_mix(rng, spads, win_max):
    gates = []
    kinds = ["reach", "bins", "runs", "reach", "none", "all", "reach", "runs", "bins", "reach", "all", "reach"]
    for index, kind in enumerate(kinds):
        if index % 3 == 0:
            n = int(rng.integers(1, spads + 1))
            window = int(rng.integers(2, win_max + 1))
            holdoff = int(rng.integers(8, 33))
        density = float(rng.choice([0.002, 0.02, 0.08, 0.25, 0.6]))
        hits = random_hits(rng, spads, density)
        if rng.random() < 0.7:
            add_returns(rng, hits, int(rng.integers(1, 8)), 4, 80, 0.5)
        gates.append(
            gate(hits,
                 n,
                 window,
                 holdoff,
                 gap=int(rng.integers(0, 3)),
                 clear_before=int(index == 5),
                 confirm=confirm_pattern(rng, kind)))
    # Full sunlight, where every position has a hit and only confirmation decides
    hits = np.ones((spads, GATE_BINS), dtype=bool)
    gates.append(gate(hits, int(rng.integers(1, spads + 1)), 2, 8, gap=0, confirm=confirm_pattern(rng, "bins")))
    return gates


def own_hit(rng, spads, win_max):
    gates = []
    # The worked example of the specification: two SPADs at 1000 and 1002,
    # N 2, window 32 (the widest of the build), holdoff 8, confirmed from 1020 on
    window = min(32, win_max)
    hits = empty(spads)
    hits[0, 1000] = True
    hits[1 % spads, 1002] = True
    confirm = np.zeros(GATE_BINS, dtype=bool)
    confirm[1020:] = True
    example = gate(hits, min(2, spads), window, 8, confirm=confirm)
    example["expect"] = []
    gates.append(example)

    # The same hits and a third SPAD later in the window: the refused bins spent
    # nothing, so the third hit meets both earlier ones
    hits = empty(spads)
    confirm = np.ones(GATE_BINS, dtype=bool)
    for base in range(200, GATE_BINS - 200, 400):
        late = int(rng.integers(3, window))
        hits[0, base] = True
        hits[1 % spads, base + 2] = True
        hits[2 % spads, base + late] = True
        confirm[base - 10:base + late] = False
        confirm[base + late:base + late + 1] = True
        confirm[base + late + 1:base + 200] = bool(rng.integers(0, 2))
    gates.append(gate(hits, min(2, spads), window, int(rng.integers(8, 33)), gap=0, confirm=confirm))

    # Confirmed positions without a hit after hits that made the count: no accept
    # until a hit arrives, at every sub-phase
    hits = empty(spads)
    confirm = np.zeros(GATE_BINS, dtype=bool)
    for k in range(SUB):
        base = 300 + 600 * k
        hits[0, base] = True
        hits[1 % spads, base + 1] = True
        confirm[base + 2:base + 2 + SUB + k] = True
        hits[2 % spads, base + 2 + SUB + k] = True
        confirm[base + 2 + SUB + k] = bool(k % 2)
    gates.append(gate(hits, min(2, spads), min(win_max, 16), 8, gap=1, confirm=confirm))

    # One confirmed bin a cycle, at each sub-phase in turn, in full sunlight
    hits = np.ones((spads, GATE_BINS), dtype=bool)
    confirm = np.zeros(GATE_BINS, dtype=bool)
    confirm[np.arange(GATE_BINS // SUB) * SUB + np.arange(GATE_BINS // SUB) % SUB] = True
    gates.append(gate(hits, spads, 2, 8, gap=0, confirm=confirm))
    return gates


TESTS = {
    "coinc_straddle": [straddle],
    "coinc_dr1": [dr1],
    "coinc_wide": [wide],
    "coinc_extremes": [extremes],
    "coinc_sunlight": [sunlight],
    "coinc_random": [random_mix],
    "coinc_confirm": [confirm_mix],
    "coinc_own_hit": [own_hit],
}


def beat_word(hits, cycle):
    word = 0
    block = hits[:, SUB * cycle:SUB * cycle + SUB]
    for s in range(hits.shape[0]):
        for k in range(SUB):
            if block[s, k]:
                word |= 1 << (s * SUB + k)
    return word


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--test", required=True)
    parser.add_argument("--build", required=True)
    parser.add_argument("--seed", type=int, required=True)
    parser.add_argument("--out", required=True)
    args = parser.parse_args()

    spads, win_max = BUILDS[args.build]
    rng = np.random.default_rng(args.seed)
    gates = []
    for maker in TESTS[args.test]:
        gates += maker(rng, spads, win_max)

    os.makedirs(args.out, exist_ok=True)
    digits = (spads * SUB + 3) // 4
    singles = 0
    accepts = 0
    known = True
    with open(os.path.join(args.out, "stim.txt"), "w") as stim, \
            open(os.path.join(args.out, "expect.txt"), "w") as expect:
        for g in gates:
            bins = clm_model.coinc(g["hits"], g["n"], g["window"], g["holdoff"])
            confirm = g["confirm"]
            if confirm is None:
                confirm = np.ones(GATE_BINS, dtype=bool)
            else:
                confirmed = bins
                bins = coinc_confirmed(g["hits"], g["n"], g["window"], g["holdoff"], confirm)
                # With every bin confirmed the own-hit term changes nothing
                if confirm.all() and bins != confirmed:
                    sys.exit("gen.py: the own-hit term changes the accepts of a fully confirmed gate")
                # The reference model's fast form must agree position for position
                eligible = g["hits"].any(axis=0) & confirm
                if bins != clm_model.coinc(g["hits"], g["n"], g["window"], g["holdoff"], eligible=eligible):
                    sys.exit("gen.py: the reference model's accepts differ from the position-by-position form")
            if "expect" in g and bins != g["expect"]:
                sys.exit("gen.py: model gives accepts %s for the worked example" % bins)
            # Two cases have a known count, so a model slip stops the test here
            if args.test == "coinc_dr1" and g is gates[0] and len(bins) != 1:
                sys.exit("gen.py: model gives %d accepts for a single hit with N=1" % len(bins))
            if args.test == "coinc_sunlight" and g["holdoff"] == 8 and len(bins) != GATE_BINS // SUB:
                sys.exit("gen.py: model gives %d accepts in full sunlight at holdoff 8" % len(bins))
            if g["clear_before"]:
                singles = 0
                accepts = 0
                known = True
            if g["clear_mid"] >= 0:
                known = False
            singles += int(np.count_nonzero(g["hits"]))
            accepts += len(bins)
            stim.write("gate %d %d %d %d %d %d\n" %
                       (g["n"], g["window"], g["holdoff"], g["gap"], g["clear_before"], g["clear_mid"]))
            for cycle in range(GATE_BINS // SUB):
                word = int(sum(1 << k for k in range(SUB) if confirm[SUB * cycle + k]))
                stim.write("%0*x %02x\n" % (digits, beat_word(g["hits"], cycle), word))
            expect.write("gate %d %d %d\n" %
                         (len(bins), singles if known else -1, accepts if known else -1))
            for b in bins:
                expect.write("acc %d\n" % b)


if __name__ == "__main__":
    main()
