#!/usr/bin/env python3
"""Reference model of Clematis-dToF at transaction level."""

import io
import math
import os
import sys
import traceback
from dataclasses import dataclass, field

import numpy as np

# Time base
GATE_BINS = 6144
COARSE_BINS = 768
WORDS = 96
WORD_BINS = 8

# Zones
ZONE_BINS = 96
GUARD_BINS = 32
DATA_BINS = 64

# Ranging arithmetic
LN2 = 2839
LN = [0] + [int(math.floor(4096.0 * math.log(n) + 0.5)) for n in range(1, 256)]
RANGE_BITS = 22
INTEN_BITS = 17
WALK_ENTRIES = 32

AMB_RECIP = {1: 22310, 2: 22795, 3: 23302}
AMB_SHIFT = 16

LFSR_TAPS = 0xB400

# Record beat
ROW_SHIFT = 62
CHAN_SHIFT = 57
ECHO_SHIFT = 55
VALID_SHIFT = 54
SAT_SHIFT = 53
RANGE_SHIFT = 31
INTEN_SHIFT = 14
WIDTH_SHIFT = 7
CONF_SHIFT = 0
CONF_BITS = 7

# Flash mode
MAX_ROWS = 4


@dataclass
class ZoneResult:
    valid: list
    base: list
    a8: int
    t8: int
    peaks: list
    y: list = field(default_factory=list, repr=False)


@dataclass
class Echo:
    valid: bool = False
    sat: bool = False
    range: int = 0
    intensity: int = 0
    width: int = 0
    conf: int = 0
    peak: int = -1
    amb: int = 0
    r: list = field(default_factory=list, repr=False)


def wrap_signed(value, bits):
    value &= (1 << bits) - 1
    if value >> (bits - 1):
        value -= 1 << bits
    return value


# Coincidence


def window_count(hits, window):
    """SPADs with a passed hit in bins max(g - window + 1, 0) to g, per bin g."""
    bins = hits.shape[1]
    index = np.arange(bins, dtype=np.int32)
    latest = np.maximum.accumulate(np.where(hits, index, -1), axis=1)
    low = np.maximum(index - window + 1, 0)
    return (latest >= low).sum(axis=0)


def coinc(hits, n, window, holdoff, eligible=None, count=None):
    """Accept gate bins of one gate, in increasing order.

    eligible, a bool per bin, limits accepts to those bins (the hit and
    confirmation terms of spatial coincidence). count, if given, is
    window_count(hits, window)."""
    hits = np.asarray(hits, dtype=bool)
    if hits.ndim != 2:
        raise ValueError("hits must be [SPADS, bins]")
    if not hits.any() or n > hits.shape[0]:
        return []
    bins = hits.shape[1]
    index = np.arange(bins, dtype=np.int32)
    none = np.int32(bins)

    # first passed hit at or after each bin
    following = np.minimum.accumulate(np.where(hits, index, none)[:, ::-1], axis=1)[:, ::-1]

    # positions that pass with the window as the only limit
    if count is None:
        count = window_count(hits, window)
    passing = count >= n
    if eligible is not None:
        passing &= eligible
        next_eligible = np.minimum.accumulate(np.where(eligible, index, none)[::-1])[::-1]
    free_accepts = np.flatnonzero(passing)

    accepts = []
    position = 0
    while True:
        # Just after an accept the spent boundary, not the window, is the
        # lower limit, up to position spent + window - 1. There the Nth
        # fresh SPAD to arrive sets the accept.
        if accepts:
            spent = accepts[-1] + holdoff - 1
            if spent + 1 >= bins:
                break
            nth = int(np.partition(following[:, spent + 1], n - 1)[n - 1])
            if eligible is not None and nth < bins:
                # the count cannot fall before spent + window, so the
                # first eligible bin from the Nth arrival on is the accept
                nth = int(next_eligible[nth])
            if nth < min(spent + window, bins):
                accepts.append(nth)
                position = nth + holdoff
                continue
            position = spent + window
        k = int(np.searchsorted(free_accepts, position))
        if k >= free_accepts.size:
            break
        accepts.append(int(free_accepts[k]))
        position = accepts[-1] + holdoff
    return accepts


def coinc_literal(hits, n, window, holdoff, confirmed=None):
    """Coincidence transcribed position by position, slow, for self-checks.
    With confirmed, a function of the bin, the hit and confirmation terms
    apply."""
    hits = np.asarray(hits, dtype=bool)
    spads, bins = hits.shape
    accepts = []
    last_accept = None
    spent = -1
    for g in range(bins):
        if last_accept is not None and g < last_accept + holdoff:
            continue
        low = max(g - window + 1, spent + 1)
        count = 0
        for s in range(spads):
            if hits[s, max(low, 0):g + 1].any():
                count += 1
        if count >= n and (confirmed is None or (hits[:, g].any() and confirmed(g))):
            accepts.append(g)
            last_accept = g
            spent = g + holdoff - 1
    return accepts


# Spatial coincidence

SKEW_MAX = 32


def neighbours(chan, t0s, masks, spads, sp_n):
    """Usable neighbours of a pixel, from its row's T0 and masks."""
    usable = []
    for other in (chan - 1, chan + 1):
        if not 0 <= other < len(t0s):
            continue
        enabled = bin(masks[other] & ((1 << spads) - 1)).count("1")
        if abs(t0s[other] - t0s[chan]) <= SKEW_MAX and enabled >= sp_n:
            usable.append(other)
    return usable


def confirmations_needed(chan, t0s, masks, spads, sp_mode, sp_n):
    return min(sp_mode, len(neighbours(chan, t0s, masks, spads, sp_n)))


def spatial_coinc(grids, t0s, masks, spads, n, window, holdoff, sp_mode, sp_n, sp_win):
    """Accepts of every pixel of one row in one shot, from the passed hits
    of each, bool [SPADS, bins]."""
    pixels = len(grids)
    need = [confirmations_needed(c, t0s, masks, spads, sp_mode, sp_n) for c in range(pixels)]
    if not any(need):
        return [coinc(grid, n, window, holdoff) for grid in grids]
    bins = grids[0].shape[1]

    # raw flags, then each flag widened by sp_win on both sides
    count = np.zeros((pixels, bins), dtype=np.int64)
    for c, grid in enumerate(grids):
        if grid.any():
            count[c] = window_count(grid, window)
    sums = np.zeros((pixels, bins + 1), dtype=np.int32)
    np.cumsum(count >= sp_n, axis=1, out=sums[:, 1:])
    index = np.arange(bins)
    reach = (sums[:, np.minimum(index + sp_win + 1, bins)] - sums[:, np.maximum(index - sp_win, 0)]) > 0

    accepts = []
    for c, grid in enumerate(grids):
        if not need[c]:
            accepts.append(coinc(grid, n, window, holdoff, count=count[c]))
            continue
        if not grid.any():
            accepts.append([])
            continue
        confirms = np.zeros(bins, dtype=np.int32)
        for other in neighbours(c, t0s, masks, spads, sp_n):
            confirms += reach[other]
        eligible = grid.any(axis=0) & (confirms >= need[c])
        accepts.append(coinc(grid, n, window, holdoff, eligible=eligible, count=count[c]))
    return accepts


def raw_flag_literal(hits, q, window, sp_n):
    spads = hits.shape[0]
    count = 0
    for s in range(spads):
        if hits[s, max(0, q - window + 1):q + 1].any():
            count += 1
    return count >= sp_n


def spatial_literal(grids, t0s, masks, spads, n, window, holdoff, sp_mode, sp_n, sp_win):
    """spatial_coinc transcribed position by position, slow, for self-checks."""
    grids = [np.asarray(grid, dtype=bool) for grid in grids]
    bins = grids[0].shape[1]
    accepts = []
    for c, grid in enumerate(grids):
        usable = neighbours(c, t0s, masks, spads, sp_n)
        need = min(sp_mode, len(usable))

        def confirmed(g):
            seen = 0
            for other in usable:
                if any(raw_flag_literal(grids[other], q, window, sp_n)
                       for q in range(max(0, g - sp_win), min(bins, g + sp_win + 1))):
                    seen += 1
            return seen >= need

        accepts.append(coinc_literal(grid, n, window, holdoff, confirmed))
    return accepts


# Coarse histogram and zone decision


def coarse_histogram(accept_bins_per_shot):
    chist = np.zeros(COARSE_BINS, dtype=np.int64)
    for accepts in accept_bins_per_shot:
        for g in accepts:
            chist[g >> 3] += 1
    return chist


def ambient_a8(c, zones):
    """Ambient per coarse bin, 8 fraction bits, from the word sums."""
    word_sums = sorted(
        (sum(c[WORD_BINS * w:WORD_BINS * w + WORD_BINS]) for w in range(WORDS)),
        reverse=True)
    rem = sum(word_sums[2 * zones:])
    return (rem * AMB_RECIP[zones]) >> AMB_SHIFT


def zone_decision(chist, zones, boxcar, cfar_k, min_sep):
    c = [int(v) for v in np.asarray(chist).reshape(-1)]
    if len(c) != COARSE_BINS:
        raise ValueError("coarse histogram must have 768 bins")
    a8 = ambient_a8(c, zones)

    # threshold
    big_a8 = boxcar * a8
    q4 = math.isqrt(big_a8)
    t8 = big_a8 + cfar_k * q4

    # boxcar and peaks
    padded = c + [0] * boxcar
    y = [sum(padded[j:j + boxcar]) for j in range(COARSE_BINS)]
    yy = [0] + y + [0]
    peaks = [j for j in range(COARSE_BINS) if yy[j + 1] > yy[j] and yy[j + 1] >= yy[j + 2]]

    # greedy selection, lower j wins a tie
    order = sorted(peaks, key=lambda j: (-y[j], j))
    taken = []
    for j in order:
        if len(taken) >= zones:
            break
        if all(abs(j - t) >= min_sep for t in taken):
            taken.append(j)

    chosen = sorted(j for j in taken if 256 * y[j] > t8)
    valid = [False] * zones
    base = [0] * zones
    for slot, j in enumerate(chosen):
        valid[slot] = True
        base[slot] = 8 * j + 4 * boxcar - 64
    return ZoneResult(valid=valid, base=base, a8=a8, t8=t8, peaks=taken, y=y)


# Fine histogram


def fine_histogram(accept_bins_per_shot, zone_result, holdoff):
    zones = len(zone_result.valid)
    dead = holdoff - 1
    h = np.zeros((zones, ZONE_BINS), dtype=np.int64)
    guard_sum = [0] * zones
    for accepts in accept_bins_per_shot:
        for g in accepts:
            for z in range(zones):
                if not zone_result.valid[z]:
                    continue
                i = g - zone_result.base[z]
                if 0 <= i < ZONE_BINS:
                    h[z, i] += 1
                    if GUARD_BINS - dead <= i < GUARD_BINS:
                        guard_sum[z] += 1
    return h, guard_sum


# Ranging


def _usable_group(base, blank, live, first):
    for d in range(first, first + 8):
        g = base + GUARD_BINS + d
        if g < 0 or g > GATE_BINS - 1 or g < blank or live[d] <= 0:
            return False
    return True


def _live_shots(h, kf, holdoff):
    dead = holdoff - 1
    live = []
    for d in range(DATA_BINS):
        i = GUARD_BINS + d
        value = kf - sum(h[i - dead:i])
        if value < h[i]:
            raise ValueError("inconsistent histogram: D < h at data bin %d" % d)
        live.append(value)
    return live


def pileup(h, kf, holdoff):
    """Per data bin (D, r, saturated) in fixed point."""
    h = [int(v) for v in h]
    live = _live_shots(h, kf, holdoff)
    r = []
    sat = []
    for d in range(DATA_BINS):
        count = h[GUARD_BINS + d]
        if live[d] == 0:
            r.append(0)
            sat.append(False)
        elif count == live[d]:
            r.append(LN[live[d]] + LN2)
            sat.append(True)
        else:
            r.append(LN[live[d]] - LN[live[d] - count])
            sat.append(False)
    return live, r, sat


def _peak_bin(r, live, kf):
    best = None
    for d in range(2, DATA_BINS - 2):
        if 16 * live[d] >= kf and (best is None or r[d] > r[best]):
            best = d
    return best


def walk_correction(intensity, walk):
    t = intensity >> 12
    if t >= WALK_ENTRIES - 1:
        return walk[WALK_ENTRIES - 1]
    step = walk[t + 1] - walk[t]
    return walk[t] + ((step * ((intensity >> 4) & 255)) >> 8)


def range_zone(h, kf, holdoff, base, blank, zone_valid, walk, cal):
    if not zone_valid:
        return Echo()
    live, r, saturated = pileup(h, kf, holdoff)
    echo = Echo(sat=any(saturated), r=r)

    # ambient
    first = _usable_group(base, blank, live, 0)
    last = _usable_group(base, blank, live, DATA_BINS - 8)
    if first and last:
        amb = (sum(r[0:8]) + sum(r[56:64])) >> 4
    elif first:
        amb = sum(r[0:8]) >> 3
    elif last:
        amb = sum(r[56:64]) >> 3
    else:
        amb = 0
    echo.amb = amb

    p = _peak_bin(r, live, kf)
    if p is None:
        return echo
    echo.peak = p
    s = [max(v - amb, 0) for v in r]
    den = sum(s[p - 2:p + 3])
    num = -2 * s[p - 2] - s[p - 1] + s[p + 1] + 2 * s[p + 2]
    if den <= 0:
        return echo

    # centroid, truncated toward zero
    off = (abs(num) * 256) // den
    if num < 0:
        off = -off

    intensity = den
    width = sum(1 for d in range(DATA_BINS) if 2 * s[d] >= s[p])
    conf = min((1 << CONF_BITS) - 1, s[p] >> 8)

    value = ((base + GUARD_BINS + p) << 8) + off + walk_correction(intensity, walk) + cal
    echo.valid = True
    echo.range = wrap_signed(value, RANGE_BITS)
    echo.intensity = intensity
    echo.width = width
    echo.conf = conf
    return echo


def range_zone_float(h, kf, holdoff, base, blank, zone_valid, walk, cal):
    if not zone_valid:
        return math.nan
    h = [int(v) for v in h]
    live = _live_shots(h, kf, holdoff)
    r = []
    for d in range(DATA_BINS):
        count = h[GUARD_BINS + d]
        if live[d] == 0:
            r.append(0.0)
        elif count == live[d]:
            r.append(math.log(2.0 * live[d]))
        else:
            r.append(-math.log1p(-count / live[d]))

    groups = []
    if _usable_group(base, blank, live, 0):
        groups.extend(r[0:8])
    if _usable_group(base, blank, live, DATA_BINS - 8):
        groups.extend(r[56:64])
    amb = sum(groups) / len(groups) if groups else 0.0

    p = _peak_bin(r, live, kf)
    if p is None:
        return math.nan
    s = [max(v - amb, 0.0) for v in r]
    den = sum(s[p - 2:p + 3])
    num = -2 * s[p - 2] - s[p - 1] + s[p + 1] + 2 * s[p + 2]
    if not den > 0:
        return math.nan

    t = math.floor(den)
    if t >= WALK_ENTRIES - 1:
        walk_value = walk[WALK_ENTRIES - 1] / 256.0
    else:
        walk_value = (walk[t] + (walk[t + 1] - walk[t]) * (den - t)) / 256.0
    return base + GUARD_BINS + p + num / den + walk_value + cal / 256.0


# Laser dither


def lfsr_dither(seed, count, enable):
    state = seed & 0xFFFF
    if state == 0:
        state = 1
    values = []
    for _ in range(count):
        values.append(state & 0xFF if enable else 0)
        state = (state >> 1) ^ (LFSR_TAPS if state & 1 else 0)
    return values


# Records


def pack_beat(chan, echo, echo_result, row=0):
    e = echo_result
    beat = (row & 0x3) << ROW_SHIFT
    beat |= (chan & 0x1F) << CHAN_SHIFT
    beat |= (echo & 0x3) << ECHO_SHIFT
    beat |= int(bool(e.sat)) << SAT_SHIFT
    if e.valid:
        beat |= 1 << VALID_SHIFT
        beat |= (e.range & ((1 << RANGE_BITS) - 1)) << RANGE_SHIFT
        beat |= (e.intensity & ((1 << INTEN_BITS) - 1)) << INTEN_SHIFT
        beat |= (e.width & 0x7F) << WIDTH_SHIFT
        beat |= (e.conf & ((1 << CONF_BITS) - 1)) << CONF_SHIFT
    return beat


def flash_shot(k, rows, kc):
    """Row of shot k of a flash line, and the shot's index in that row's
    own line of kc + kf shots."""
    if k < rows * kc:
        return k % rows, k // rows
    fine = k - rows * kc
    return fine % rows, kc + fine // rows


def split_flash_shots(shots, rows, kc, kf):
    """Hits of a flash line's shots, keyed by line shot index, as one
    line-mode shot dict per row."""
    per_row = [dict() for _ in range(rows)]
    for k, hits in shots.items():
        if not 0 <= k < rows * (kc + kf):
            raise ValueError("flash shot %d outside 0 to %d" % (k, rows * (kc + kf) - 1))
        row, own = flash_shot(k, rows, kc)
        per_row[row][own] = list(hits)
    return per_row


def flash_beats(row_results, zones):
    """Beats of a flash line in pixel order, from each row's results."""
    beats = []
    for row, results in enumerate(row_results):
        for c, res in enumerate(results):
            for z in range(zones):
                beats.append(pack_beat(c, z, res["echoes"][z], row))
    return beats


# Blooming suppression


def bloom_source(echo, src_min):
    return echo.valid and (echo.sat or echo.intensity >= src_min)


def bloom_marks(echoes, radius, shift, tol, src_min):
    """Marks of one row, per channel and echo slot, from the echoes as
    ranged. Valid, SAT and intensity are never those after a mark, so the
    marks do not depend on any order."""
    chans = len(echoes)
    marks = [[False] * len(slots) for slots in echoes]
    for c, slots in enumerate(echoes):
        for z, echo in enumerate(slots):
            if not echo.valid:
                continue
            for other in range(c - radius, c + radius + 1):
                if other == c or not 0 <= other < chans:
                    continue
                for source in echoes[other]:
                    if (bloom_source(source, src_min) and
                            abs(echo.range - source.range) <= 256 * tol and
                            (echo.intensity << shift) < source.intensity):
                        marks[c][z] = True
    return marks


def bloom_beats(beats, echoes, cfg):
    """Beats of one row as they leave, with o_tuser, from the ranged beats
    in pixel order. BL_MODE 2 clears VALID of a marked beat and keeps every
    other field."""
    if cfg["bl_mode"] == 0:
        return [(beat, 0) for beat in beats]
    marks = bloom_marks(echoes, cfg["bl_radius"], cfg["bl_shift"], cfg["bl_tol"],
                        cfg["bl_src_min"])
    zones = len(echoes[0]) if echoes else 0
    out = []
    for i, beat in enumerate(beats):
        marked = marks[i // zones][i % zones]
        if marked and cfg["bl_mode"] == 2:
            beat &= ~(1 << VALID_SHIFT)
        out.append((beat, int(marked)))
    return out


# Whole line

CFG_NAMES = ("num_ch", "spads", "win_max", "zones", "kc", "kf", "period", "n",
             "window", "holdoff", "blank", "boxcar", "cfar_k", "min_sep")
CFG_OPTIONAL = {"row": 0, "sp_mode": 0, "sp_n": 2, "sp_win": 4, "bl_mode": 0, "bl_radius": 1,
                "bl_shift": 2, "bl_tol": 4, "bl_src_min": 0x8000}


def _clamp(value, low, high):
    return max(low, min(high, value))


def clamp_config(cfg):
    """Clamp as an apply does, so active values pass unchanged."""
    out = dict(cfg)
    out["kc"] = _clamp(cfg["kc"], 1, 255)
    out["kf"] = _clamp(cfg["kf"], 1, 255)
    out["period"] = _clamp(cfg["period"], 960, 65535)
    out["n"] = _clamp(cfg["n"], 1, cfg["spads"])
    out["window"] = _clamp(cfg["window"], 2, cfg["win_max"])
    out["holdoff"] = _clamp(cfg["holdoff"], 8, 32)
    out["blank"] = _clamp(cfg["blank"], 0, GATE_BINS - 1)
    out["boxcar"] = _clamp(cfg["boxcar"], 1, 4)
    out["cfar_k"] = cfg["cfar_k"] & 0xFF
    out["min_sep"] = _clamp(cfg["min_sep"], 8, 63)
    out["sp_mode"] = _clamp(cfg["sp_mode"] & 3, 0, 2)
    out["sp_n"] = _clamp(cfg["sp_n"] & 31, 1, cfg["spads"])
    out["sp_win"] = _clamp(cfg["sp_win"] & 15, 0, 8)
    bloom = dict(CFG_OPTIONAL, **cfg)
    out["bl_mode"] = _clamp(bloom["bl_mode"] & 3, 0, 2)
    out["bl_radius"] = _clamp(bloom["bl_radius"] & 3, 1, 2)
    out["bl_shift"] = _clamp(bloom["bl_shift"] & 15, 1, 8)
    out["bl_tol"] = bloom["bl_tol"] & 0xFF
    out["bl_src_min"] = bloom["bl_src_min"] & ((1 << INTEN_BITS) - 1)
    return out


class _Hits(list):
    """Hits of one shot read in bulk, which keep their array for
    shot_table. They are never changed after reading."""

    table = None


def _hit_table(text):
    """Hit lines "hit C S T" as an int array [count, 3], or None unless
    every line has exactly that form with decimal numbers of at most 18
    characters."""
    if not text:
        return np.zeros((0, 3), dtype=np.int64)
    if not text.isascii():
        return None
    data = np.frombuffer(text.encode("ascii"), dtype=np.uint8)
    if data[-1] != ord("\n"):
        return None
    ends = np.flatnonzero(data == ord("\n"))
    starts = np.concatenate(([0], ends[:-1] + 1))
    length = ends - starts
    if length.min() < 9 or length.max() > 24:
        return None
    for i, char in enumerate(b"hit "):
        if not np.all(data[starts + i] == char):
            return None

    # Only digits and single spaces after the prefix, a minus sign only
    # in front of a digit at the start of a number
    allowed = np.zeros(256, dtype=bool)
    allowed[list(b"0123456789 -\nhit")] = True
    if not allowed[data].all():
        return None
    letters = np.zeros(256, dtype=bool)
    letters[list(b"hit")] = True
    if np.count_nonzero(letters[data]) != 3 * starts.size:
        return None
    space = data == ord(" ")
    spaces = np.flatnonzero(space)
    if spaces.size != 3 * starts.size or not (np.array_equal(spaces[0::3], starts + 3) and
                                              np.all(spaces[2::3] < ends)):
        return None
    after = data[1:]
    if np.any(space[:-1] & ((after == ord(" ")) | (after == ord("\n")))):
        return None
    minus = np.flatnonzero(data == ord("-"))
    if minus.size and not (np.all(data[minus - 1] == ord(" ")) and
                           np.all((data[minus + 1] >= ord("0")) & (data[minus + 1] <= ord("9")))):
        return None

    values = np.fromstring(text.replace("hit", ""), dtype=np.int64, sep=" ")
    if values.size != 3 * starts.size:
        return None
    return values.reshape(-1, 3)


def _shot_blocks(text):
    """Shots of an event file from its first shot line on, each an int
    array [count, 3], or None where only the line reader can judge the
    text."""
    shots = {}
    pieces = text.split("shot ")
    if pieces[0]:
        return None
    for piece in pieces[1:]:
        number, newline, hits = piece.partition("\n")
        if not newline or not (number.isascii() and number.isdigit()):
            return None
        k = int(number)
        if k in shots:
            return None
        table = _hit_table(hits)
        if table is None:
            return None
        shots[k] = table
    return shots


def read_events(path):
    """Read one line's event file.

    One item a line, ``#`` starts a comment, numbers are decimal unless
    marked hex:

    cfg NAME VALUE   every name of CFG_NAMES once, the active settings
    cfg row R        optional, 0 to 3, default 0: the row of the pixels,
                     written into the ROW field of every beat
    cfg sp_mode V    optional, as are sp_n and sp_win, with the reset
                     values 0, 2 and 4 as defaults
    cfg bl_mode V    optional, as are bl_radius, bl_shift, bl_tol and
                     bl_src_min, with the reset values 0, 1, 2, 4 and 0x8000
                     (given in decimal) as defaults
    ch C MASK T0 CAL every channel 0 to num_ch - 1, MASK in hex, CAL signed
    walk I VALUE     every entry 0 to 31
    shot K           starts shot K, 0 to kc + kf - 1, coarse shots first
    hit C S T        SPAD S of channel C fired T fine bins after the laser
                     pulse of the current shot, so its gate bin is T - T0

    A flash line is modelled one row at a time. The file of row R holds
    ``cfg row R``, the T0, mask and CAL of row R's pixels, and row R's own
    kc + kf shots (see flash_shot), each hit timed from that shot's pulse,
    so the shot's own dither is already taken out.
    """
    with open(path) as f:
        text = f.read()

    # The shots of a file as the testbench writes them are read in bulk,
    # and anything else line by line
    head = text
    fast = None
    start = text.find("\nshot ")
    if start >= 0:
        fast = _shot_blocks(text[start + 1:])
        if fast is not None:
            head = text[:start + 1]

    cfg = dict(CFG_OPTIONAL)
    channels = {}
    walk = {}
    shots = {}
    current = None
    for number, raw in enumerate(io.StringIO(head), 1):
        line = raw.split("#", 1)[0].split()
        if not line:
            continue
        where = "%s:%d" % (path, number)
        try:
            kind = line[0]
            if kind == "hit" and len(line) == 4:
                if current is None:
                    raise ValueError("hit before the first shot")
                shots[current].append((int(line[1]), int(line[2]), int(line[3])))
            elif kind == "cfg" and len(line) == 3:
                if line[1] not in CFG_NAMES and line[1] not in CFG_OPTIONAL:
                    raise ValueError("unknown setting")
                cfg[line[1]] = int(line[2], 10)
            elif kind == "ch" and len(line) == 5:
                channels[int(line[1])] = (int(line[2], 16), int(line[3]), int(line[4]))
            elif kind == "walk" and len(line) == 3:
                walk[int(line[1])] = int(line[2])
            elif kind == "shot" and len(line) == 2:
                current = int(line[1])
                shots.setdefault(current, [])
            else:
                raise ValueError("unknown line")
        except ValueError as exc:
            raise ValueError("%s: %s: %s" % (where, exc, raw.strip())) from None

    missing = [name for name in CFG_NAMES if name not in cfg]
    if missing:
        raise ValueError("%s: missing cfg %s" % (path, " ".join(missing)))
    cfg = clamp_config(cfg)
    if not 0 <= cfg["row"] < MAX_ROWS:
        raise ValueError("%s: row must be 0 to %d" % (path, MAX_ROWS - 1))
    if cfg["zones"] not in AMB_RECIP:
        raise ValueError("%s: zones must be 1 to 3" % path)
    for c in range(cfg["num_ch"]):
        if c not in channels:
            raise ValueError("%s: missing ch %d" % (path, c))
    if sorted(walk) != list(range(WALK_ENTRIES)):
        raise ValueError("%s: walk needs entries 0 to 31" % path)
    total = cfg["kc"] + cfg["kf"]
    for k, hits in (fast or shots).items():
        if not 0 <= k < total:
            raise ValueError("%s: shot %d outside 0 to %d" % (path, k, total - 1))
        if fast is not None:
            bad = np.flatnonzero((hits[:, 0] < 0) | (hits[:, 0] >= cfg["num_ch"]) |
                                 (hits[:, 1] < 0) | (hits[:, 1] >= cfg["spads"]))
            if bad.size:
                c, s = (int(v) for v in hits[bad[0], :2])
                raise ValueError("%s: hit on channel %d SPAD %d" % (path, c, s))
            shots[k] = _Hits(zip(*hits.T.tolist()))
            shots[k].table = hits
            continue
        for c, s, _ in hits:
            if not (0 <= c < cfg["num_ch"] and 0 <= s < cfg["spads"]):
                raise ValueError("%s: hit on channel %d SPAD %d" % (path, c, s))
    return cfg, channels, [walk[i] for i in range(WALK_ENTRIES)], shots


def shot_table(hits):
    """Hits of one shot as an int array [count, 3] sorted by channel."""
    table = getattr(hits, "table", None)
    if table is None:
        table = np.array(hits, dtype=np.int64).reshape(-1, 3)
    return table[np.argsort(table[:, 0], kind="stable")]


def passed_hits(table, chan, mask, t0, blank, spads):
    """Front end: bool [SPADS, 6144] of the passed hits of one channel."""
    grid = np.zeros((spads, GATE_BINS), dtype=bool)
    start, end = np.searchsorted(table[:, 0], [chan, chan + 1])
    spad = table[start:end, 1]
    g = table[start:end, 2] - t0
    keep = ((mask >> spad) & 1).astype(bool) & (g >= 0) & (g < GATE_BINS) & (g >= blank)
    grid[spad[keep], g[keep]] = True
    return grid


def shot_accepts(table, cfg, channels):
    """Passed hits and accept bins of every channel in one shot."""
    grids = []
    for chan in range(cfg["num_ch"]):
        mask, t0, _ = channels[chan]
        grids.append(passed_hits(table, chan, mask, t0, cfg["blank"], cfg["spads"]))
    singles = [int(grid.sum()) for grid in grids]
    if cfg["sp_mode"] == 0:
        return singles, [coinc(grid, cfg["n"], cfg["window"], cfg["holdoff"]) for grid in grids]
    t0s = [channels[c][1] for c in range(cfg["num_ch"])]
    masks = [channels[c][0] for c in range(cfg["num_ch"])]
    accepts = spatial_coinc(grids, t0s, masks, cfg["spads"], cfg["n"], cfg["window"], cfg["holdoff"],
                            cfg["sp_mode"], cfg["sp_n"], cfg["sp_win"])
    return singles, accepts


def simulate_line(cfg, channels, walk, shots):
    """Every result of one line, per channel, as a dict."""
    cfg = dict(CFG_OPTIONAL, **cfg)
    kc = cfg["kc"]
    kf = cfg["kf"]
    zones = cfg["zones"]
    per_shot = [shot_accepts(shot_table(shots.get(k, [])), cfg, channels) for k in range(kc + kf)]
    results = []
    for chan in range(cfg["num_ch"]):
        cal = wrap_signed(channels[chan][2], 16)
        accepts = [shot[1][chan] for shot in per_shot]
        singles = sum(shot[0][chan] for shot in per_shot)
        chist = coarse_histogram(accepts[:kc])
        zone = zone_decision(chist, zones, cfg["boxcar"], cfg["cfar_k"], cfg["min_sep"])
        h, guard = fine_histogram(accepts[kc:], zone, cfg["holdoff"])
        echoes = []
        floats = []
        for z in range(zones):
            args = (h[z], kf, cfg["holdoff"], zone.base[z], cfg["blank"], zone.valid[z], walk, cal)
            echoes.append(range_zone(*args))
            floats.append(range_zone_float(*args))
        results.append({
            "chist": chist,
            "zone": zone,
            "h": h,
            "guard": guard,
            "echoes": echoes,
            "floats": floats,
            "singles": singles,
            "accepts": sum(len(a) for a in accepts),
        })
    return results


def run_line(event_file_path, out_path):
    """Expected results of one line, one item a line, in this order:

    zone C VALID_BITS BASE...        zone set, valid bits in hex, a base per slot
    chist C W WORD                   coarse word W, bin 8W + k in bits 8k+7:8k, hex
    guard C Z SUM                    guard sum of zone slot Z
    fhist C Z I COUNT                nonzero fine bins of valid zones
    beat BEAT                        record beats as ranged, in stream order, 64-bit hex
    out BEAT TUSER                   the same beats as they leave, after blooming
                                     suppression, with their o_tuser bit
    singles C N / accepts C N        passed hits and accepts over the line
    range_float C Z VALUE            double-precision range, or nan

    C is the channel. With ``cfg row R`` only the ROW field of the beats
    changes, so the rest describes the pixels of row R.
    """
    cfg, channels, walk, shots = read_events(event_file_path)
    results = simulate_line(cfg, channels, walk, shots)
    zones = cfg["zones"]
    out = []
    for c, res in enumerate(results):
        zone = res["zone"]
        bits = sum(1 << z for z in range(zones) if zone.valid[z])
        out.append("zone %d %x %s" % (c, bits, " ".join(str(b) for b in zone.base)))
    for c, res in enumerate(results):
        chist = res["chist"]
        for w in range(WORDS):
            word = 0
            for k in range(WORD_BINS):
                word |= int(chist[WORD_BINS * w + k]) << (8 * k)
            out.append("chist %d %d %016x" % (c, w, word))
    for c, res in enumerate(results):
        for z in range(zones):
            out.append("guard %d %d %d" % (c, z, res["guard"][z]))
    for c, res in enumerate(results):
        for z in range(zones):
            if not res["zone"].valid[z]:
                continue
            for i in np.flatnonzero(res["h"][z]):
                out.append("fhist %d %d %d %d" % (c, z, i, res["h"][z][i]))
    beats = [pack_beat(c, z, res["echoes"][z], cfg["row"]) for c, res in enumerate(results)
             for z in range(zones)]
    out.extend("beat %016x" % beat for beat in beats)
    echoes = [res["echoes"] for res in results]
    out.extend("out %016x %d" % pair for pair in bloom_beats(beats, echoes, cfg))
    for c, res in enumerate(results):
        out.append("singles %d %d" % (c, res["singles"]))
        out.append("accepts %d %d" % (c, res["accepts"]))
    for c, res in enumerate(results):
        for z in range(zones):
            value = res["floats"][z]
            text = "nan" if math.isnan(value) else repr(value)
            out.append("range_float %d %d %s" % (c, z, text))
    with open(out_path, "w") as f:
        f.write("\n".join(out) + "\n")
    return results


def serve(command):
    """Answers requests from stdin, one a line, each holding the arguments
    of the one-shot command. The answer is OK, or FAILED with the reason.
    A testbench keeps one process for a whole test this way, because
    starting Python and importing NumPy for every line took about half of
    the model's CPU time.

    A request may begin with a tag (@N), which starts its answer, so that
    the testbench can tell the answer of each request. ``--bytes PATH N``
    pairs after the tag name input files and the bytes the testbench wrote
    to them. A file of another size is refused before the command runs,
    because a model reading a file that is still being written would give
    a wrong result with no error."""
    for request in sys.stdin:
        words = request.split()
        tag = ""
        if words and words[0].startswith("@"):
            tag = words.pop(0) + " "
        try:
            while words[:1] == ["--bytes"]:
                if len(words) < 3:
                    raise ValueError("--bytes needs PATH BYTES")
                size = os.path.getsize(words[1])
                if size != int(words[2]):
                    raise ValueError("%s has %d bytes, %s were written" % (words[1], size, words[2]))
                del words[:3]
            command(words)
            status = "OK"
        except (OSError, ValueError) as exc:
            status = "FAILED %s" % exc
        except Exception as exc:  # noqa: BLE001
            traceback.print_exc()
            status = "FAILED %s: %s" % (type(exc).__name__, exc)
        sys.stdout.write(tag + " ".join(status.split())[:1000] + "\n")
        sys.stdout.flush()
    return 0


def run_args(args):
    if len(args) != 2:
        raise ValueError("expected EVENT_FILE OUT_FILE, got %d arguments" % len(args))
    run_line(args[0], args[1])


def main(argv):
    if argv[1:] == ["--serve"]:
        return serve(run_args)
    if len(argv) != 3:
        sys.stderr.write("usage: clm_model.py EVENT_FILE OUT_FILE\n"
                         "       clm_model.py --serve\n")
        return 2
    try:
        run_line(argv[1], argv[2])
    except (OSError, ValueError) as exc:
        sys.stderr.write("clm_model: %s\n" % exc)
        return 1
    return 0


if __name__ == "__main__":
    sys.exit(main(sys.argv))
