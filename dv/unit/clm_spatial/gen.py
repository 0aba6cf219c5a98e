#!/usr/bin/env python3
"""Gate beats of a chain of spatial stages and their expected flags and confirmations."""

import argparse
import os
import sys

import numpy as np

# SPADS, WIN_MAX, ROWS of each build
BUILDS = {
    "default": (16, 32, 4),
    "ch1": (16, 32, 4),
    "ch4": (16, 32, 4),
    "ch32": (16, 32, 4),
    "spads4": (4, 32, 4),
    "spads12": (12, 32, 4),
    "win8": (16, 8, 4),
    "zones1": (16, 32, 4),
    "zones3": (16, 32, 4),
    "rows1": (16, 32, 1),
}

CHANNELS = 5
GATE_CYCLES = 768
GATE_BINS = 6144
SUB = 8
SKEW_MAX = 32
T0_MAX = 1023
PERIOD_MIN = 960
SP_WIN_MAX = 8
NBR_LO = 0
NBR_HI = 1


class Build:

    def __init__(self, name):
        self.spads, self.win_max, self.rows = BUILDS[name]


# Model


def raw_flags(hits, sp_n, window):
    """Raw flag of every gate bin: SP_N SPADs with a hit in the window ending there."""
    index = np.arange(GATE_BINS)
    latest = np.maximum.accumulate(np.where(hits, index, -1), axis=1)
    low = np.maximum(index - window + 1, 0)
    return (latest >= low).sum(axis=0) >= sp_n


def near_flag(flags, sp_win):
    """A flag at some bin within sp_win of each bin, inside the gate."""
    sums = np.concatenate([[0], np.cumsum(flags.astype(np.int64))])
    index = np.arange(GATE_BINS)
    low = np.maximum(index - sp_win, 0)
    high = np.minimum(index + sp_win, GATE_BINS - 1)
    return sums[high + 1] - sums[low] > 0


def confirmations(sp_mode, sp_win, usable_flags):
    """Confirmation of every gate bin from the flags of the usable neighbours."""
    need = min(sp_mode, len(usable_flags))
    if need == 0:
        return np.ones(GATE_BINS, dtype=bool)
    count = np.zeros(GATE_BINS, dtype=np.int64)
    for flags in usable_flags:
        count += near_flag(flags, sp_win)
    return count >= need


def usable_bits(epoch, sp_n):
    """Usable pair of every channel and row, from T0 and the SPAD masks."""
    bits = np.zeros((CHANNELS, len(epoch["t0"]), 2), dtype=bool)
    for row, (t0, mask) in enumerate(zip(epoch["t0"], epoch["mask"])):
        for c in range(CHANNELS):
            for side, n in ((NBR_LO, c - 1), (NBR_HI, c + 1)):
                if 0 <= n < CHANNELS:
                    close = abs(t0[n] - t0[c]) <= SKEW_MAX
                    enough = bin(mask[n]).count("1") >= sp_n
                    bits[c, row, side] = close and enough
    return bits


def literal_check(rng, hits, flags, sp_n, window):
    """Some bins of the flags again, one at a time, so a slip of the fast form stops here."""
    for q in rng.integers(0, GATE_BINS, 24):
        low = max(0, q - window + 1)
        count = sum(1 for s in range(hits.shape[0]) if hits[s, low:q + 1].any())
        if (count >= sp_n) != flags[q]:
            sys.exit("gen.py: raw flag of bin %d differs from its literal form" % q)


def literal_confirm(rng, confirm, sp_mode, sp_win, usable_flags):
    need = min(sp_mode, len(usable_flags))
    for g in rng.integers(0, GATE_BINS, 24):
        low = max(0, g - sp_win)
        high = min(GATE_BINS - 1, g + sp_win)
        count = sum(1 for f in usable_flags if f[low:high + 1].any())
        if (count >= need) != confirm[g]:
            sys.exit("gen.py: confirmation of bin %d differs from its literal form" % g)


# Stimulus


def epoch(build, sp_mode, sp_n, sp_win, window, flash, t0, mask, shots, blank=0, coinc_n=2, holdoff=8):
    """Settings held over a run of shots, with T0 and mask per row and channel."""
    return {
        "sp_mode": sp_mode,
        "sp_n": sp_n,
        "sp_win": sp_win,
        "window": window,
        "flash": flash,
        "t0": [list(r) for r in t0],
        "mask": [list(r) for r in mask],
        "shots": shots,
        "blank": blank,
        "coinc_n": coinc_n,
        "holdoff": holdoff,
    }


def shot(dither, hits, period=PERIOD_MIN, settle=0, coarse=1):
    """One shot: dither, hits of every channel before masking, slot spacing."""
    return {"dither": dither, "hits": hits, "period": period, "settle": settle, "coarse": coarse}


def all_mask(build):
    return (1 << build.spads) - 1


def same_rows(build, values):
    return [list(values) for _ in range(build.rows)]


def no_hits(build):
    return np.zeros((CHANNELS, build.spads, GATE_BINS), dtype=bool)


def random_hits(rng, build, density, returns, spread):
    hits = rng.random((CHANNELS, build.spads, GATE_BINS)) < density
    for _ in range(returns):
        centre = int(rng.integers(0, GATE_BINS))
        width = int(rng.integers(1, 24))
        prob = float(rng.choice([0.2, 0.5, 0.9]))
        for c in range(CHANNELS):
            if rng.random() < 0.2:
                continue
            start = min(max(centre + int(rng.integers(-spread, spread + 1)), 0), GATE_BINS - 1)
            stop = min(start + width, GATE_BINS)
            hits[c, :, start:stop] |= rng.random((build.spads, stop - start)) < prob
    return hits


def single_flag(build, hits, channel, q):
    """Hits that raise the raw flag at bin q with SP_N 2 and WINDOW 2, and at no other bin past 1."""
    if q == 0:
        hits[channel, 0, 0] = True
        hits[channel, 1 % build.spads, 0] = True
        return
    hits[channel, 0, q - 1] = True
    hits[channel, 1 % build.spads, q] = True


def skew_cases(rng, build):
    """Neighbours four cycles late and early at every sub-phase."""
    epochs = []
    # Channel 1 runs 32 bins late of 0 and 2, channel 3 32 bins early of 2 and 4
    base = int(rng.integers(32, T0_MAX - 64))
    t0 = [base, base + 32, base, base - 32, base]
    for sp_mode in (1, 2):
        shots = []
        for sub in range(SUB):
            hits = random_hits(rng, build, 0.002, 40, 6)
            # Single flags of the late and early channels at the reach of the others
            for g in range(200, GATE_BINS - 200, 97):
                single_flag(build, hits, 1 + 2 * (g % 2), g)
                hits[0, 2 % build.spads, g - 4] = True
            shots.append(shot(8 * int(rng.integers(0, 32)) + sub, hits))
        epochs.append(
            epoch(build, sp_mode, 2, int(rng.integers(0, SP_WIN_MAX + 1)), 2, 0, same_rows(build, t0),
                  same_rows(build, [all_mask(build)] * CHANNELS), shots))
    return epochs


def reach_cases(rng, build):
    """Flags exactly at and one bin past the reach, at the ends of the gate."""
    epochs = []
    t0 = [int(v) for v in rng.integers(0, 9, CHANNELS) + 500]
    for sp_win in (0, 1, 4, 7, SP_WIN_MAX):
        shots = []
        for _ in range(2):
            hits = no_hits(build)
            # Lone flags, so a confirmation runs exactly from q - sp_win to
            # q + sp_win, on two channels of every three
            for q in (0, 1, sp_win, sp_win + 1, 300, 301 + 2 * sp_win, 2000, 2002 + 2 * sp_win + 1, 3000,
                      GATE_BINS - 2 - sp_win, GATE_BINS - 1 - sp_win, GATE_BINS - 2, GATE_BINS - 1):
                for c in range(CHANNELS):
                    if (q + c) % 3 != 0:
                        single_flag(build, hits, c, q)
            for c in range(CHANNELS):
                for s in range(build.spads):
                    hits[c, s, rng.integers(0, GATE_BINS, 4)] = True
            shots.append(shot(int(rng.integers(0, 256)), hits))
        for sp_mode in (1, 2):
            epochs.append(
                epoch(build, sp_mode, 2, sp_win, 2, 0, same_rows(build, t0),
                      same_rows(build, [all_mask(build)] * CHANNELS), shots))
    return epochs


def boundary_cases(rng, build):
    """Flags at the end of one gate and the start of the next, rows 32 cycles apart."""
    epochs = []
    rows = build.rows
    # Row 0 ends as late as a gate can, and the next row starts as early as it can
    t0 = []
    for row in range(rows):
        if row % 2 == 0:
            t0.append([T0_MAX - 32, T0_MAX - 4, T0_MAX, T0_MAX - 30, T0_MAX - 1])
        else:
            t0.append([30, 0, 20, 52, 3])
    mask = same_rows(build, [all_mask(build)] * CHANNELS)
    for sp_mode in (1, 2):
        shots = []
        for index in range(2 * rows + 1):
            hits = no_hits(build)
            row_late = index % rows % 2 == 0
            for c in range(CHANNELS):
                # Late rows flag only at their end and early rows only at
                # their start, each channel in about half the shots, so a
                # flag taken from the wrong gate shows as a confirmation
                if rng.random() < 0.5:
                    continue
                if row_late:
                    for q in (GATE_BINS - 1, GATE_BINS - 3, GATE_BINS - 6):
                        single_flag(build, hits, c, q)
                    hits[c, :, GATE_BINS - 12:GATE_BINS] |= rng.random((build.spads, 12)) < 0.3
                else:
                    for q in (0, 2, 5):
                        single_flag(build, hits, c, q)
                    hits[c, :, 0:12] |= rng.random((build.spads, 12)) < 0.3
            # Some hits in the middle, so the middle bins are refused and confirmed too
            hits[:, :, 3000:3004] |= rng.random((CHANNELS, build.spads, 4)) < 0.5
            dither = 255 if row_late else 0
            shots.append(shot(dither, hits, period=PERIOD_MIN))
        epochs.append(epoch(build, sp_mode, 2, SP_WIN_MAX, 2, int(rows > 1), t0, mask, shots))
    return epochs


def first_beat_cases(rng, build):
    """Lone neighbour flags at bin 7 and in the last bin of a gate, with the next first bins refused."""
    epochs = []
    # Channels 1 and 3 run 32 bins late and early of the others, and only they
    # flag near the ends of a gate. Bin 7 reaches down to bin 7 - SP_WIN, so
    # the first shot refuses the first bins. The second shot flags only in its
    # last bin and the third nowhere near either end, so a confirmation of a
    # first bin of the third shot could only come from the previous gate.
    base = int(rng.integers(32, T0_MAX - 64))
    t0 = [base, base + 32, base, base - 32, base]
    for sp_mode, sp_win in ((1, 1), (2, 4)):
        shots = []
        for index, dither in enumerate((0, 255, 0)):
            hits = no_hits(build)
            for c in (1, 3):
                if index == 0:
                    single_flag(build, hits, c, 7)
                elif index == 1:
                    single_flag(build, hits, c, GATE_BINS - 1)
            hits[:, :, 3000:3004] |= rng.random((CHANNELS, build.spads, 4)) < 0.5
            shots.append(shot(dither, hits))
        mask = same_rows(build, [all_mask(build)] * CHANNELS)
        epochs.append(epoch(build, sp_mode, 2, sp_win, 2, 0, same_rows(build, t0), mask, shots))
    return epochs


def usable_cases(rng, build):
    """One neighbour unusable, both unusable, and the edge channels."""
    epochs = []
    full = all_mask(build)
    few = 1
    rows = build.rows
    for sp_mode in (1, 2):
        # Row 0: channel 2 loses channel 1 to skew and channel 3 to its mask, and
        # channel 4 loses its only neighbour to the mask. The other rows have
        # neighbours 10 and exactly 32 bins apart, or far apart and masked.
        t0 = [[100, 100, 133, 110, 90]]
        mask = [[full, full, full, few if build.spads > 1 else 0, full]]
        for row in range(1, rows):
            t0.append([[200, 210, 220, 230, 240], [0, 800, 32, 0, 1023], [400, 368, 400, 432, 400]][row % 3])
            mask.append([[full] * CHANNELS, [full, 3, full, full, 0], [full] * CHANNELS][row % 3])
        shots = []
        for index in range(2 * rows):
            hits = random_hits(rng, build, 0.001, 60, 5)
            shots.append(shot(int(rng.integers(0, 256)), hits, period=int(rng.integers(PERIOD_MIN, 1000))))
        epochs.append(epoch(build, sp_mode, 2, int(rng.integers(0, 9)), int(rng.integers(2, build.win_max + 1)),
                            int(rows > 1), t0, mask, shots))
    return epochs


def mode_off_case(rng, build):
    """SP_MODE 0, with settings that would refuse most bins if it were on."""
    t0 = same_rows(build, [10, 12, 14, 16, 18])
    hits = random_hits(rng, build, 0.001, 20, 100)
    return [
        epoch(build, 0, build.spads, 0, 2, 0, t0, same_rows(build, [all_mask(build)] * CHANNELS),
              [shot(int(rng.integers(0, 256)), hits),
               shot(int(rng.integers(0, 256)), random_hits(rng, build, 0.01, 5, 100))])
    ]


def random_t0(rng):
    t0 = [int(rng.integers(0, T0_MAX + 1))]
    for _ in range(CHANNELS - 1):
        kind = rng.random()
        if kind < 0.6:
            step = int(rng.integers(-SKEW_MAX, SKEW_MAX + 1))
        elif kind < 0.75:
            step = int(rng.choice([-SKEW_MAX - 1, SKEW_MAX + 1, -SKEW_MAX, SKEW_MAX]))
        else:
            step = int(rng.integers(-600, 601))
        t0.append(min(max(t0[-1] + step, 0), T0_MAX))
    return t0


def random_mask(rng, build):
    full = all_mask(build)
    if rng.random() < 0.7:
        return full
    return int(rng.integers(0, full + 1))


def random_epochs(rng, build):
    epochs = []
    # Every mode comes up, and SP_MODE 0 first, as after reset
    modes = [0] + [int(m) for m in rng.permutation([0, 1, 1, 1, 2, 2, 2])]
    for sp_mode in modes:
        flash = int(build.rows > 1 and rng.random() < 0.5)
        rows = build.rows
        t0 = [random_t0(rng) for _ in range(rows)]
        mask = [[random_mask(rng, build) for _ in range(CHANNELS)] for _ in range(rows)]
        window = int(rng.choice([2, int(rng.integers(2, build.win_max + 1)), build.win_max]))
        sp_n = int(rng.choice([1, 2, int(rng.integers(1, build.spads + 1)), build.spads]))
        sp_win = int(rng.choice([0, SP_WIN_MAX, int(rng.integers(0, SP_WIN_MAX + 1))]))
        blank = int(rng.choice([0, 0, int(rng.integers(0, GATE_BINS))]))
        shots = []
        for _ in range(int(rng.integers(2, 6)) if flash == 0 else rows + int(rng.integers(1, 4))):
            density = float(rng.choice([0.0005, 0.002, 0.01, 0.05]))
            hits = random_hits(rng, build, density, int(rng.integers(0, 80)), int(rng.integers(0, 16)))
            shots.append(
                shot(int(rng.integers(0, 256)),
                     hits,
                     period=int(rng.choice([PERIOD_MIN, int(rng.integers(PERIOD_MIN, 1100))])),
                     settle=int(rng.integers(0, 40)),
                     coarse=int(rng.integers(0, 2))))
        epochs.append(
            epoch(build, sp_mode, sp_n, sp_win, window, flash, t0, mask, shots, blank=blank,
                  coinc_n=int(rng.integers(1, build.spads + 1)), holdoff=int(rng.integers(8, 33))))
    return epochs


def directed(rng, build):
    # The first-beat case runs first, so that a first bin confirmed from the
    # wrong beat is reported here before the stage's lookup assertion, which
    # also fires in the idle cycles after a gate
    return (first_beat_cases(rng, build) + mode_off_case(rng, build) + skew_cases(rng, build) +
            reach_cases(rng, build) + boundary_cases(rng, build) + usable_cases(rng, build) +
            mode_off_case(rng, build))


TESTS = {
    "spatial_directed": directed,
    "spatial_random": random_epochs,
}

# Output


def schedule(ep, rows):
    """Gate start cycle and row of every shot and channel, by the shot timing of line and flash mode."""
    starts = []
    slot = 8
    last_end = -1
    for index, sh in enumerate(ep["shots"]):
        row = index % rows if ep["flash"] else 0
        if index:
            slot = slot + sh["period"]
            if ep["flash"]:
                # The row changes at every flash shot, so the slot waits for
                # the previous gates to end and for the settle time
                slot = max(slot, last_end + 1 + sh["settle"])
        fire = slot + (sh["dither"] >> 3)
        sub = sh["dither"] & 7
        first = [fire + ((sub + ep["t0"][row][c]) >> 3) for c in range(CHANNELS)]
        starts.append((row, first))
        last_end = max(first) + GATE_CYCLES - 1
    return starts


def gate_hits(ep, sh, row, c):
    hits = sh["hits"][c].copy()
    for s in range(hits.shape[0]):
        if not (ep["mask"][row][c] >> s) & 1:
            hits[s, :] = False
    hits[:, :ep["blank"]] = False
    return hits


def beat_words(hits):
    """Hits of each gate cycle in hex, SPAD s in bits s * 8 + 7 to s * 8, sub-phase k in bit k of those."""
    per_spad = [pack_bins(hits[s]) for s in range(hits.shape[0])]
    return ["".join("%02x" % per_spad[s][j] for s in reversed(range(hits.shape[0]))) for j in range(GATE_CYCLES)]


def pack_bins(bits):
    """Eight bins of each gate cycle as a byte, bit k for sub-phase k."""
    return (bits.reshape(GATE_CYCLES, SUB).astype(np.int64) << np.arange(SUB)).sum(axis=1)


def write_epoch(ep, build, rng, stim, counts):
    rows = build.rows
    bits = usable_bits(ep, ep["sp_n"])
    stim.write("cfg %d %d %d %d %d %d %d\n" % (ep["sp_mode"], ep["sp_n"], ep["sp_win"], ep["window"], ep["flash"],
                                             ep["coinc_n"], ep["holdoff"]))
    for c in range(CHANNELS):
        word = 0
        for row in range(rows):
            for side in (NBR_LO, NBR_HI):
                if bits[c, row, side]:
                    word |= 1 << (2 * row + side)
        stim.write("use %d %x\n" % (c, word))

    starts = schedule(ep, rows)
    beats = {}
    end = 0
    for index, (sh, (row, first)) in enumerate(zip(ep["shots"], starts)):
        hits = [gate_hits(ep, sh, row, c) for c in range(CHANNELS)]
        flags = [raw_flags(h, ep["sp_n"], ep["window"]) for h in hits]
        literal_check(rng, hits[2], flags[2], ep["sp_n"], ep["window"])
        for c in range(CHANNELS):
            usable = [flags[n] for side, n in ((NBR_LO, c - 1), (NBR_HI, c + 1)) if bits[c, row, side]]
            confirm = confirmations(ep["sp_mode"], ep["sp_win"], usable)
            if ep["sp_mode"] == 0:
                confirm[:] = True
            else:
                literal_confirm(rng, confirm, ep["sp_mode"], ep["sp_win"], usable)
            counts["bins"] += GATE_BINS
            counts["refused"] += int(np.count_nonzero(~confirm))
            counts["flags"] += int(np.count_nonzero(flags[c]))
            words = beat_words(hits[c])
            flag_bytes = pack_bins(flags[c])
            confirm_bytes = pack_bins(confirm)
            for j in range(GATE_CYCLES):
                phase = ((ep["flash"] << 6) | (row << 4) | (sh["coarse"] << 3) | (int(index == 0) << 2) |
                         (int(index == len(starts) - 1) << 1) | (index & 1))
                cycle = first[c] + j
                if (cycle, c) in beats:
                    sys.exit("gen.py: gates of channel %d overlap" % c)
                beats[(cycle, c)] = "%d %s %x %x %x" % (j, words[j], phase, flag_bytes[j], confirm_bytes[j])
        end = max(end, max(first) + GATE_CYCLES)

    idle = 0
    for cycle in range(end):
        if not any((cycle, c) in beats for c in range(CHANNELS)):
            idle += 1
            continue
        if idle:
            stim.write("idle %d\n" % idle)
            idle = 0
        stim.write("beat " + " ".join(beats.get((cycle, c), "-1 0 0 0 0") for c in range(CHANNELS)) + "\n")
    stim.write("done\n")


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--test", required=True)
    parser.add_argument("--build", required=True)
    parser.add_argument("--seed", type=int, required=True)
    parser.add_argument("--out", required=True)
    args = parser.parse_args()

    build = Build(args.build)
    rng = np.random.default_rng(args.seed)
    epochs = TESTS[args.test](rng, build)

    os.makedirs(args.out, exist_ok=True)
    counts = {"bins": 0, "refused": 0, "flags": 0}
    with open(os.path.join(args.out, "stim.txt"), "w") as stim:
        stim.write("channels %d rows %d\n" % (CHANNELS, build.rows))
        for ep in epochs:
            write_epoch(ep, build, rng, stim, counts)
    print("gen.py: %d epochs, %d gate bins, %d refused, %d raw flags" %
          (len(epochs), counts["bins"], counts["refused"], counts["flags"]))
    # A stimulus that refuses nothing, or everything, would not test the confirmation
    if counts["refused"] == 0 or counts["refused"] == counts["bins"]:
        sys.exit("gen.py: no mix of confirmed and refused bins")


if __name__ == "__main__":
    main()
