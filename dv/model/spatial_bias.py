#!/usr/bin/env python3
"""Range bias of the pileup correction with spatial coincidence, from a
synthetic scene run through the reference model."""

import math
import os
import sys
import time

import numpy as np

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
import clm_model as m  # noqa: E402

# Line and settings, reset values where the register has one
NUM_CH = 16
SPADS = 16
KC = 8
KF = 32
ZONES = 2
N = 2
WINDOW = 8
HOLDOFF = 8
BOXCAR = 2
CFAR_K = 0x30
MIN_SEP = 16
SP_N = 2
SP_WIN = 4

# Scene. The target covers every channel of the line, so channels 0 and
# 15 have one neighbour on it and the others two.
TARGET = 600.0
SIGMA = 1.5
PHOTONS = 3.0
AMBIENTS = (1.0e-4, 1.0e-3, 3.0e-3, 1.0e-2)
LINES = 8
SEED = 4242

# The coincidence is causal and the confirmation looks SP_WIN bins ahead,
# so the accepts below GATE_CUT - SP_WIN are exactly those of a full gate.
# Only the first GATE_CUT bins are drawn, which keeps the run short, and
# the zone decision sees ambient in those bins alone.
GATE_CUT = 1024

# An echo further than this from the target is counted as a miss
MISS = 32.0
MIN_PIXELS = 32


def draw_shot(rng, ambient):
    """Passed hits of every channel in one shot, all SPADs enabled and T0 0."""
    grids = rng.random((NUM_CH, SPADS, GATE_CUT)) < ambient
    for c in range(NUM_CH):
        count = rng.poisson(PHOTONS)
        bins = np.floor(TARGET + SIGMA * rng.standard_normal(count) + 0.5).astype(np.int64)
        grids[c, rng.integers(0, SPADS, count), bins] = True
    return list(grids)


def range_errors(shots, sp_mode):
    """Double-precision range error of the echo nearest the target, per
    channel, or None for a miss."""
    t0s = [0] * NUM_CH
    masks = [(1 << SPADS) - 1] * NUM_CH
    accepts = [m.spatial_coinc(grids, t0s, masks, SPADS, N, WINDOW, HOLDOFF, sp_mode, SP_N, SP_WIN)
               for grids in shots]
    errors = []
    count = 0
    for c in range(NUM_CH):
        own = [shot[c] for shot in accepts]
        count += sum(len(a) for a in own)
        zone = m.zone_decision(m.coarse_histogram(own[:KC]), ZONES, BOXCAR, CFAR_K, MIN_SEP)
        h, _ = m.fine_histogram(own[KC:], zone, HOLDOFF)
        best = None
        for z in range(ZONES):
            value = m.range_zone_float(h[z], KF, HOLDOFF, zone.base[z], 0, zone.valid[z], [0] * 32, 0)
            if not math.isnan(value) and abs(value - TARGET) <= MISS:
                if best is None or abs(value - TARGET) < abs(best):
                    best = value - TARGET
        errors.append(best)
    return errors, count


def main():
    start = time.process_time()
    print("Range error of the double-precision range against the target at %.1f, in fine bins" % TARGET)
    print("%d channels, KC %d, KF %d, N %d, W %d, holdoff %d, SP_N %d, SP_WIN %d, "
          "return %.1f photons with sigma %.1f, %d lines a level"
          % (NUM_CH, KC, KF, N, WINDOW, HOLDOFF, SP_N, SP_WIN, PHOTONS, SIGMA, LINES))
    print("Shift is the mean change against SP_MODE 0 over the pixels ranged in both, on the same hits")
    print("%-9s %7s %6s %6s %8s %8s %8s %8s %8s %8s %8s"
          % ("ambient", "SP_MODE", "ranged", "misses", "mean", "spread", "std-err", "median", "shift",
             "std-err", "accepts"))
    failed = False
    for level, ambient in enumerate(AMBIENTS):
        rng = np.random.default_rng(SEED + level)
        lines = [[draw_shot(rng, ambient) for _ in range(KC + KF)] for _ in range(LINES)]
        plain = None
        for sp_mode in (0, 1, 2):
            found = []
            accepts = 0
            for shots in lines:
                errors, count = range_errors(shots, sp_mode)
                found.extend(errors)
                accepts += count
            if plain is None:
                plain = found
            per_shot = accepts / (LINES * NUM_CH * (KC + KF))
            values = np.array([e for e in found if e is not None])
            pairs = np.array([e - p for e, p in zip(found, plain) if e is not None and p is not None])
            misses = len(found) - values.size
            if values.size < MIN_PIXELS or pairs.size < MIN_PIXELS:
                print("%-9.0e %7d %6d %6d   no figure, fewer than %d pixels ranged"
                      % (ambient, sp_mode, values.size, misses, MIN_PIXELS))
                failed = True
                continue
            spread = float(values.std(ddof=1))
            shift_err = float(pairs.std(ddof=1)) / math.sqrt(pairs.size)
            print("%-9.0e %7d %6d %6d %+8.3f %8.3f %8.3f %+8.3f %+8.3f %8.3f %8.2f"
                  % (ambient, sp_mode, values.size, misses, values.mean(), spread,
                     spread / math.sqrt(values.size), float(np.median(values)), pairs.mean(), shift_err,
                     per_shot))
    print("Accepts are per pixel and shot. CPU %.1f s" % (time.process_time() - start))
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
