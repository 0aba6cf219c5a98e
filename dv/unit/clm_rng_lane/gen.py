#!/usr/bin/env python3
"""Synthetic fine histograms and expected echoes for the ranging testbench."""

import argparse
import math
import os
import re
import sys

import numpy as np
from scipy.stats import norm

ROOT = os.path.dirname(os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(__file__)))))
sys.path.insert(0, os.path.join(ROOT, "dv", "model"))
import clm_model  # noqa: E402

GATE_BINS = 6144
ZONE_BINS = 96
GUARD_BINS = 32
DATA_BINS = 64
LEAD = 32
PIXELS = 2000
MIN_SIGNAL = 50
FLASH_LINES = 4

# Special pixel kinds, passed to the testbench as a tag
TAG_RANDOM = 0
TAG_REVIEW = 1
TAG_DIRECTED = 2


def build_params(build):
    values = {"CLM_NUM_CH": 16, "CLM_ZONES": 2, "CLM_ROWS": 4}
    with open(os.path.join(ROOT, "rtl", f"build_{build}.f")) as f:
        for line in f:
            for key in values:
                m = re.search(key + r"=(\d+)", line)
                if m:
                    values[key] = int(m.group(1))
    return values["CLM_NUM_CH"], values["CLM_ZONES"], values["CLM_ROWS"]


def simulate(rng, kf, holdoff, base, blank, amb_rate, sig_rate, center, sigma):
    """Per-shot detection with dead time over the zone and 32 bins ahead of it.

    Returns the zone histogram and the number of accepts caused by signal
    photons in the data bins.
    """
    n = LEAD + ZONE_BINS
    pos = base - LEAD + np.arange(n)
    open_bins = (pos >= 0) & (pos <= GATE_BINS - 1) & (pos >= blank)
    # Pulse energy integrated over each fine bin
    edges = np.arange(n + 1) - 0.5 - (LEAD + GUARD_BINS + center)
    shape = np.diff(norm.cdf(edges / sigma))
    shape = shape / shape.sum()
    sig = rng.poisson(sig_rate * shape, size=(kf, n)) > 0
    amb = rng.poisson(amb_rate, size=(kf, n)) > 0
    photon = (sig | amb) & open_bins
    next_ok = np.zeros(kf, dtype=np.int64)
    accepts = np.zeros((kf, n), dtype=bool)
    for b in range(n):
        acc = photon[:, b] & (b >= next_ok)
        accepts[:, b] = acc
        next_ok = np.where(acc, b + holdoff, next_ok)
    h = accepts[:, LEAD:].sum(axis=0).astype(np.int64)
    signal = int((accepts & sig & ~amb)[:, LEAD + GUARD_BINS:].sum())
    return h, signal


def random_pixel(rng, kf, holdoff, blank):
    # The signal floor rises with every retry, so a short line still gets there
    floor = max(0.3, 1.5 * MIN_SIGNAL / kf)
    while True:
        base = int(rng.integers(64, GATE_BINS - 200))
        amb_rate = float(rng.choice([0.0, rng.uniform(0.0, 0.01), rng.uniform(0.0, 0.06)]))
        sig_rate = float(rng.uniform(floor, max(4.0, 2 * floor)))
        floor *= 1.2
        center = float(rng.uniform(6.0, 58.0))
        sigma = float(rng.uniform(0.4, 4.0))
        h, signal = simulate(rng, kf, holdoff, base, blank, amb_rate, sig_rate, center, sigma)
        if signal >= MIN_SIGNAL:
            return base, h


def random_zone(rng, kf, holdoff, blank):
    if rng.random() < 0.05:
        return dict(base=int(rng.integers(0, 6000)), valid=False, h=rng.integers(0, 3, ZONE_BINS),
                    tag=TAG_DIRECTED)
    base, h = random_pixel(rng, kf, holdoff, blank)
    return dict(base=base, h=h, valid=True, tag=TAG_RANDOM)


def review_pixel():
    """Kf 100, holdoff 32, no ambient, 93 shots taken before data bin 32."""
    h = np.zeros(ZONE_BINS, dtype=np.int64)
    early = [4, 8, 12, 16, 18, 15, 12, 8]
    for d, v in enumerate(early):
        h[GUARD_BINS + 24 + d] = v
    for d, v in enumerate([3, 2, 1, 0, 1]):
        h[GUARD_BINS + 32 + d] = v
    return h


def saturated_pixel(kf, holdoff, d0):
    """A return on every shot at data bin d0, nothing live behind it."""
    h = np.zeros(ZONE_BINS, dtype=np.int64)
    h[GUARD_BINS + d0] = kf
    return h


def guard_sum(h, holdoff):
    dead = holdoff - 1
    return int(h[GUARD_BINS - dead:GUARD_BINS].sum())


def flash_cal(line_cal, line, row):
    return line_cal + row * (37 * (line + 1) - 90)


def expected(line, zn, cal):
    """Expected fields of one zone, fixed-point and double precision, with its calibration."""
    h = zn["h"]
    args_model = (h, line["kf"], line["holdoff"], zn["base"], line["blank"], zn["valid"],
                  line["walk"], cal)
    echo = clm_model.range_zone(*args_model)
    flt = clm_model.range_zone_float(*args_model)
    counted = zn["tag"] == TAG_RANDOM
    flt_fixed = 0 if math.isnan(flt) else int(round(flt * 4096))
    return (f"{int(echo.valid)} {int(echo.sat)} {echo.range} {echo.intensity} {echo.width} "
            f"{echo.conf} {int(counted)} {int(not math.isnan(flt))} {flt_fixed} {zn['tag']}"), echo


def write_channel(f, line, ch):
    valid_bits = sum(1 << z for z, zn in enumerate(ch["zones"]) if zn["valid"])
    f.write(f"{ch['cal']} {valid_bits}\n")
    for zn in ch["zones"]:
        fields, echo = expected(line, zn, ch["cal"])
        f.write(f"{zn['base']} {guard_sum(zn['h'], line['holdoff'])} {fields} {echo.peak}\n")
        f.write(" ".join(str(int(v)) for v in zn["h"]) + "\n")


def walk_table(rng):
    amp = int(rng.integers(-400, 400))
    return [int(round(amp * math.exp(-i / 6.0))) + int(rng.integers(-8, 8)) for i in range(32)]


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--test", required=True)
    parser.add_argument("--build", required=True)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--out", required=True)
    args = parser.parse_args()

    num_ch, zones, rows = build_params(args.build)
    rng = np.random.default_rng(args.seed)
    per_line = num_ch * zones
    lines = []

    # Directed pixels first, then random ones up to the pixel count
    directed = []
    directed.append(dict(kf=100, holdoff=32, blank=0, base=1000, h=review_pixel(), valid=True,
                         tag=TAG_REVIEW))
    directed.append(dict(kf=50, holdoff=16, blank=0, base=2000, h=saturated_pixel(50, 16, 20),
                         valid=True, tag=TAG_DIRECTED))
    directed.append(dict(kf=255, holdoff=32, blank=0, base=3000, h=saturated_pixel(255, 32, 40),
                         valid=True, tag=TAG_DIRECTED))
    directed.append(dict(kf=40, holdoff=8, blank=0, base=500, h=np.zeros(ZONE_BINS, np.int64),
                         valid=True, tag=TAG_DIRECTED))
    garbage = rng.integers(0, 4, ZONE_BINS)
    directed.append(dict(kf=40, holdoff=8, blank=0, base=600, h=garbage, valid=False,
                         tag=TAG_DIRECTED))
    for base, blank in [(-60, 0), (-100, 0), (-32, 0), (GATE_BINS - 70, 0), (GATE_BINS - 40, 0),
                        (GATE_BINS - 96, 0), (90, 100), (200, 260), (-8192, 0), (8191 - 95, 0)]:
        h, _ = simulate(rng, 120, 12, base, blank, 0.02, 3.0, 30.0, 1.5)
        directed.append(dict(kf=120, holdoff=12, blank=blank, base=base, h=h, valid=True,
                             tag=TAG_DIRECTED))

    # One line per directed pixel, the rest of the line random with the same settings
    pixels = 0
    queue = list(directed)
    while pixels < PIXELS or queue:
        if queue:
            first = queue.pop(0)
            kf, holdoff, blank = first["kf"], first["holdoff"], first["blank"]
        else:
            first = None
            kf = int(rng.choice([int(rng.integers(40, 80)), int(rng.integers(80, 256)), 255]))
            holdoff = int(rng.integers(8, 33))
            blank = 0
        # No walk or calibration on the review line, so its range is the centroid alone
        review = first is not None and first["tag"] == TAG_REVIEW
        walk = [0] * 32 if review else walk_table(rng)
        line = dict(kf=kf, holdoff=holdoff, blank=blank, walk=walk,
                    stagger=int(rng.integers(0, 2)), chans=[])
        for c in range(num_ch):
            cal = 0 if review and c == 0 else int(rng.integers(-1024, 1024))
            zs = []
            for z in range(zones):
                if first is not None and c == 0 and z == 0:
                    zs.append(first)
                    continue
                zs.append(random_zone(rng, kf, holdoff, blank))
                pixels += zs[-1]["valid"]
            line["chans"].append(dict(cal=cal, zones=zs))
        lines.append(line)

    # Flash lines take the last line's settings, with new pixels in every row
    flash = []
    last = lines[-1]
    for fl in range(FLASH_LINES if rows > 1 else 0):
        flash.append([[dict(cal=flash_cal(ch["cal"], fl, r),
                            zones=[random_zone(rng, last["kf"], last["holdoff"], last["blank"])
                                   for _ in range(zones)])
                       for ch in last["chans"]] for r in range(rows)])

    with open(os.path.join(args.out, "vectors.txt"), "w") as f:
        f.write(f"{num_ch} {zones} {len(lines)}\n")
        for line in lines:
            f.write(f"{line['kf']} {line['holdoff']} {line['blank']} {line['stagger']}\n")
            f.write(" ".join(str(w) for w in line["walk"]) + "\n")
            for ch in line["chans"]:
                write_channel(f, line, ch)
        f.write(f"{len(flash)} {rows}\n")
        for flash_line in flash:
            for row in flash_line:
                for ch in row:
                    write_channel(f, last, ch)


if __name__ == "__main__":
    main()
