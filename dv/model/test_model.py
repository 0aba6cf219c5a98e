#!/usr/bin/env python3
"""Self-checks of the reference model against cases worked out by hand."""

import contextlib
import io
import math
import os
import random
import subprocess
import sys
import tempfile
import traceback

import numpy as np

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
import clm_model as m  # noqa: E402
import clm_stat_model as s  # noqa: E402

CHECKS = []


def check(function):
    CHECKS.append(function)
    return function


def hits_at(spads, points):
    grid = np.zeros((spads, m.GATE_BINS), dtype=bool)
    for s, g in points:
        grid[s, g] = True
    return grid


def histogram(counts):
    h = np.zeros(m.ZONE_BINS, dtype=np.int64)
    for i, v in counts.items():
        h[i] = v
    return h


ZERO_WALK = [0] * 32


# Coincidence


@check
def dr1_single_hit_is_spent():
    grid = hits_at(16, [(0, 100)])
    assert m.coinc(grid, 1, 32, 8) == [100]


@check
def dr3_every_spad_every_bin():
    grid = np.ones((16, m.GATE_BINS), dtype=bool)
    assert m.coinc(grid, 1, 8, 8) == list(range(0, m.GATE_BINS, 8))


@check
def spent_hit_does_not_count_again():
    # without the spent boundary the hit at 18 would give an accept at 21
    grid = hits_at(4, [(0, 10), (1, 12), (0, 18), (1, 21), (2, 22)])
    assert m.coinc(grid, 2, 8, 8) == [12, 22]


@check
def window_edge():
    grid = hits_at(4, [(0, 10), (1, 14)])
    assert m.coinc(grid, 2, 4, 8) == []
    assert m.coinc(grid, 2, 5, 8) == [14]


@check
def same_spad_twice_counts_once():
    grid = hits_at(4, [(0, 10), (0, 11)])
    assert m.coinc(grid, 2, 8, 8) == []


@check
def first_bins_of_gate():
    grid = hits_at(4, [(0, 0), (1, 1)])
    assert m.coinc(grid, 2, 8, 8) == [1]
    assert m.coinc(hits_at(4, [(3, 6143)]), 1, 8, 8) == [6143]


@check
def coinc_matches_literal_reading():
    rng = random.Random(7)
    for trial in range(60):
        spads = rng.choice([1, 4, 12, 16])
        bins = 400
        density = rng.choice([0.01, 0.05, 0.2, 0.6])
        grid = np.zeros((spads, m.GATE_BINS), dtype=bool)
        grid[:, :bins] = np.random.default_rng(trial).random((spads, bins)) < density
        n = rng.randint(1, spads)
        window = rng.randint(2, 32)
        holdoff = rng.randint(8, 32)
        fast = m.coinc(grid, n, window, holdoff)
        slow = m.coinc_literal(grid[:, :bins], n, window, holdoff)
        assert fast == slow, (trial, n, window, holdoff)


# Zone decision


@check
def dr2_separation_skips_near_peak():
    c = np.zeros(768, dtype=np.int64)
    c[14], c[17], c[23] = 60, 50, 45
    z = m.zone_decision(c, 2, 1, 0, 8)
    assert z.peaks == [14, 23]
    assert z.valid == [True, True]
    assert z.base == [8 * 14 + 4 - 64, 8 * 23 + 4 - 64] == [52, 124]


@check
def dr2_wide_separation_middle_highest():
    # 115 is taken first and blocks both others, so one zone only
    c = np.zeros(768, dtype=np.int64)
    c[100], c[115], c[130] = 50, 60, 55
    z = m.zone_decision(c, 2, 1, 0, 20)
    assert z.peaks == [115]
    assert z.valid == [True, False]
    assert z.base[0] == 8 * 115 + 4 - 64


@check
def dr2_wide_separation_outer_highest():
    c = np.zeros(768, dtype=np.int64)
    c[100], c[115], c[130] = 60, 50, 55
    z = m.zone_decision(c, 2, 1, 0, 20)
    assert z.peaks == [100, 130]
    assert z.valid == [True, True]
    assert z.base == [804 - 64, 1044 - 64]


@check
def zones_numbered_by_position():
    c = np.zeros(768, dtype=np.int64)
    c[400], c[100], c[600] = 30, 20, 10
    z = m.zone_decision(c, 3, 1, 0, 16)
    assert z.peaks == [400, 100, 600]
    assert z.base == [8 * 100 - 60, 8 * 400 - 60, 8 * 600 - 60]


@check
def flat_ambient_threshold():
    # ws = 8 each, rem = 736, a8 = 736 * 22795 >> 16 = 255, A8 = 510,
    # q4 = 22, T8 = 510 + 48 * 22 = 1566 and the only peak (j = 0, y = 2) fails
    c = np.ones(768, dtype=np.int64)
    z = m.zone_decision(c, 2, 2, 0x30, 16)
    assert z.a8 == 255
    assert z.t8 == 1566
    assert z.peaks == [0]
    assert z.valid == [False, False]


@check
def dark_channel_single_count():
    # rem = 0 gives T8 = 0, so the lone count makes a zone (256 > 0), but
    # an empty fine histogram leaves den = 0 and the echo invalid
    c = np.zeros(768, dtype=np.int64)
    c[300] = 1
    z = m.zone_decision(c, 2, 2, 0x30, 16)
    assert z.t8 == 0
    assert z.peaks == [299]
    assert z.valid == [True, False]
    assert z.base[0] == 8 * 299 + 8 - 64
    echo = m.range_zone(np.zeros(96, dtype=np.int64), 32, 8, z.base[0], 0, True, ZERO_WALK, 0)
    assert not echo.valid and not echo.sat
    assert m.pack_beat(0, 0, echo) == 0
    empty = m.zone_decision(np.zeros(768, dtype=np.int64), 2, 2, 0x30, 16)
    assert empty.peaks == [] and empty.valid == [False, False]


@check
def threshold_is_strict():
    # ZONES 1 drops the two largest words, rem = 20 + 20 + 2 = 42,
    # a8 = 42 * 22310 >> 16 = 14
    c = np.zeros(768, dtype=np.int64)
    for w in (10, 20, 30, 40):
        c[8 * w] = 20
    c[8 * 50] = 2
    z = m.zone_decision(c, 1, 1, 0, 16)
    assert z.a8 == (42 * 22310) >> 16 == 14
    assert z.t8 == 14
    assert z.valid == [True]
    z = m.zone_decision(c, 1, 1, 16 * 2, 16)
    # q4 = isqrt(14) = 3, T8 = 14 + 32 * 3 = 110, y = 20 gives 5120 > 110
    assert z.t8 == 110
    # ones in odd bins and 2 at bin 100: rem = 386 - 6 - 4 = 376, a8 = 127,
    # q4 = 11, k = 35 gives T8 = 512 = 256 * y exactly, which fails
    c1 = np.zeros(768, dtype=np.int64)
    c1[1::2] = 1
    c1[100] = 2
    z = m.zone_decision(c1, 1, 1, 35, 16)
    assert z.a8 == 127 and z.t8 == 512
    assert z.peaks == [100] and z.valid == [False]
    z = m.zone_decision(c1, 1, 1, 34, 16)
    assert z.t8 == 501 and z.valid == [True]
    c2 = np.zeros(768, dtype=np.int64)
    c2[8] = 1
    c2[16] = 1
    c2[24] = 1
    c2[32] = 1
    # ZONES 1: rem = 2, a8 = 2 * 22310 >> 16 = 0, so T8 = 0
    z = m.zone_decision(c2, 1, 1, 0, 8)
    assert z.a8 == 0 and z.valid == [True] and z.base[0] == 8 * 8 - 60


@check
def boxcar_past_end_reads_zero():
    c = np.zeros(768, dtype=np.int64)
    c[767] = 9
    z = m.zone_decision(c, 1, 4, 0, 16)
    # y[764..767] = 9, the peak is the first of them
    assert z.peaks == [764]
    assert z.base == [8 * 764 + 16 - 64]


# Fine histogram


@check
def fine_histogram_overlap_and_guard():
    zone = m.ZoneResult(valid=[True, True], base=[100, 150], a8=0, t8=0, peaks=[])
    shots = [[120, 150, 178], [178], [300]]
    h, guard = m.fine_histogram(shots, zone, 8)
    assert h[0, 20] == 1 and h[0, 50] == 1 and h[0, 78] == 2
    assert h[1, 0] == 1 and h[1, 28] == 2
    assert int(h.sum()) == 7
    # guard bins 25 to 31 hold bin 28 of zone 1 only
    assert guard == [0, 2]


@check
def fine_histogram_skips_invalid_zone():
    zone = m.ZoneResult(valid=[True, False], base=[100, 100], a8=0, t8=0, peaks=[])
    h, guard = m.fine_histogram([[131]], zone, 32)
    assert h[0, 31] == 1 and h[1].sum() == 0
    assert guard == [1, 0]


# Ranging


def wide_return():
    counts = {i: 3 for i in range(1, 32)}
    counts.update({32: 3, 33: 2, 34: 1, 35: 0, 36: 1})
    return histogram(counts)


@check
def wide_return_behind_guard_load():
    # D = 7, 7, 8, 10, 13 at data bins 0..4, r = 2292, 1378, 547, 0, 328;
    # only bins 2.. may be the peak, so p = 2; amb = 4545 >> 4 = 284;
    # den = 3409, num = -5022, off = -377
    echo = m.range_zone(wide_return(), 100, 32, 1000, 0, True, ZERO_WALK, 0)
    assert echo.valid and not echo.sat
    assert echo.r[:6] == [2292, 1378, 547, 0, 328, 0]
    assert echo.amb == 284
    assert echo.peak == 2
    assert echo.intensity == 3409
    assert echo.width == 3
    assert echo.conf == 1
    assert echo.range == (1034 << 8) - 377 == 264327
    # near zone bin 32, far from 36
    assert abs(echo.range / 256 - 1032.5) < 0.1
    value = m.range_zone_float(wide_return(), 100, 32, 1000, 0, True, ZERO_WALK, 0)
    assert abs(value - echo.range / 256) < 0.05


@check
def walk_and_calibration():
    walk = [100, -100] + [0] * 30
    # t = 0, fraction 3409 >> 4 & 255 = 213, (-200 * 213) >>> 8 = -167
    assert m.walk_correction(3409, walk) == -67
    echo = m.range_zone(wide_return(), 100, 32, 1000, 0, True, walk, -5)
    assert echo.range == 264327 - 67 - 5
    table = list(range(0, 320, 10))
    assert m.walk_correction(31 << 12, table) == 310
    assert m.walk_correction(100000, table) == 240 + ((10 * ((100000 >> 4) & 255)) >> 8)
    assert m.walk_correction(130000, table) == 310
    value = m.range_zone_float(wide_return(), 100, 32, 1000, 0, True, walk, -5)
    assert abs(value - echo.range / 256) < 0.05


@check
def one_group_below_blank():
    # group 0 sits at gate 1032..1039, partly below BLANK 1035, so amb
    # comes from the last group alone and is 0: den = 4545, off = -298
    echo = m.range_zone(wide_return(), 100, 32, 1000, 1035, True, ZERO_WALK, 0)
    assert echo.amb == 0
    assert echo.intensity == 4545
    assert echo.range == (1034 << 8) - 298


@check
def dr4_dead_bins_after_full_return():
    h = histogram({40: 10})
    live, r, sat = m.pileup(h, 10, 8)
    assert live[8] == 10 and sat[8] and r[8] == 9431 + 2839
    for d in range(9, 16):
        assert live[d] == 0 and r[d] == 0 and not sat[d]
    assert live[16] == 10
    echo = m.range_zone(h, 10, 8, 500, 0, True, ZERO_WALK, 0)
    assert echo.valid and echo.sat
    assert echo.peak == 8 and echo.intensity == 12270
    assert echo.width == 1 and echo.conf == 47
    assert echo.range == (500 + 40) << 8


@check
def live_shot_floor_for_peak():
    # Kf = 100: D = 7 is eligible (112), D = 6 is not (96)
    h = histogram({25: 94, 52: 3})
    live, r, _ = m.pileup(h, 100, 32)
    assert live[20] == 6 and r[20] == m.LN[6] - m.LN[3]
    echo = m.range_zone(h, 100, 32, 0, 0, True, ZERO_WALK, 0)
    assert echo.peak != 20
    h = histogram({25: 93, 52: 3})
    echo = m.range_zone(h, 100, 32, 0, 0, True, ZERO_WALK, 0)
    assert echo.peak == 20


@check
def peak_tie_takes_lower_bin():
    h = histogram({42: 5, 62: 5})
    echo = m.range_zone(h, 50, 8, 0, 0, True, ZERO_WALK, 0)
    assert echo.peak == 10


@check
def centroid_limits():
    # 95 shots taken in guard bin 28 leave data bins 0..3 with D <= 5,
    # below the floor, so p = 4 with r = 0 and only p-2 carries signal:
    # r[2] = LN5 - LN4 = 914, amb = 914 >> 4 = 57, den = 857, off = -512
    h = histogram({28: 95, 34: 1})
    echo = m.range_zone(h, 100, 8, 0, 0, True, ZERO_WALK, 0)
    assert echo.peak == 4
    assert echo.amb == 57 and echo.intensity == 857
    assert echo.range == (36 << 8) - 512
    # s[p] = 0 so every data bin meets the half-height rule
    assert echo.width == 64 and echo.conf == 0


@check
def return_in_first_coarse_bin():
    # L = 1, j = 0: base -60, data bins at gate -28..35, group 0 outside
    c = np.zeros(768, dtype=np.int64)
    c[0] = 50
    z = m.zone_decision(c, 1, 1, 0, 8)
    assert z.base == [-60]
    counts = {64: 5}
    counts.update({i: 1 for i in range(88, 96)})
    h = histogram(counts)
    echo = m.range_zone(h, 20, 8, -60, 0, True, ZERO_WALK, 0)
    # group 1 telescopes to LN20 - LN12 = 2093, amb = 261
    assert echo.amb == 261
    assert echo.peak == 32
    assert echo.intensity == 12271 - 11092 - 261 == 918
    assert echo.width == 1 and echo.conf == 3
    assert echo.range == 4 << 8


@check
def return_in_last_coarse_bin():
    c = np.zeros(768, dtype=np.int64)
    c[767] = 50
    z = m.zone_decision(c, 1, 1, 0, 8)
    assert z.base == [6076]
    counts = {64: 5}
    counts.update({i: 1 for i in range(32, 40)})
    echo = m.range_zone(histogram(counts), 20, 8, 6076, 0, True, ZERO_WALK, 0)
    assert echo.amb == 261
    assert echo.intensity == 918
    assert echo.range == 6140 << 8


@check
def invalid_zone_reports_nothing():
    h = histogram({40: 10})
    echo = m.range_zone(h, 10, 8, 500, 0, False, ZERO_WALK, 0)
    assert not echo.valid and not echo.sat and echo.range == 0
    assert math.isnan(m.range_zone_float(h, 10, 8, 500, 0, False, ZERO_WALK, 0))


@check
def float_range_by_hand():
    # one bin of h = 5 of D = 20, no ambient: r = ln(4/3) at p, num = 0
    h = histogram({50: 5})
    value = m.range_zone_float(h, 20, 8, 100, 0, True, [256] * 32, 128)
    assert abs(value - (100 + 50 + 1.0 + 0.5)) < 1e-12


@check
def wrap_to_22_bits():
    assert m.wrap_signed(-1, 22) == -1
    assert m.wrap_signed(1 << 21, 22) == -(1 << 21)
    assert m.wrap_signed((1 << 21) - 1, 22) == (1 << 21) - 1


# Dither and records


@check
def lfsr_first_values():
    # 0xACE1 -> 0xE270 -> 0x7138 -> 0x389C
    assert m.lfsr_dither(0xACE1, 4, True) == [0xE1, 0x70, 0x38, 0x9C]
    assert m.lfsr_dither(0xACE1, 3, False) == [0, 0, 0]
    assert m.lfsr_dither(0x0001, 2, True) == [0x01, 0x00]


@check
def beat_fields():
    # ROW 63:62, CHAN 61:57, ECHO 56:55, VALID 54, SAT 53, RANGE 52:31,
    # INTEN 30:14, WIDTH 13:7, CONF 6:0
    echo = m.Echo(valid=True, sat=True, range=-1, intensity=0x1ABCD, width=64, conf=0x7F)
    assert m.pack_beat(5, 1, echo) == 0x0AFFFFFFEAF3607F
    assert m.pack_beat(5, 1, echo, 3) == 0xCAFFFFFFEAF3607F
    echo = m.Echo(valid=False, sat=True, range=123, intensity=5, width=3, conf=9)
    assert m.pack_beat(2, 0, echo) == 0x0420000000000000
    assert m.pack_beat(2, 0, echo, 1) == 0x4420000000000000
    echo = m.Echo(valid=True, range=1, intensity=1, width=1, conf=1)
    assert m.pack_beat(31, 2, echo, 2) == ((2 << 62) | (31 << 57) | (2 << 55) | (1 << 54) | (1 << 31) |
                                           (1 << 14) | (1 << 7) | 1)
    # a confidence of 128 would spill into WIDTH without the 7-bit field
    echo = m.Echo(valid=True, range=0, intensity=0, width=5, conf=0x80)
    assert m.pack_beat(0, 0, echo) == (1 << 54) | (5 << 7)


@check
def confidence_fits_seven_bits():
    # the largest s[p]: a bin saturated with all 255 live shots and no
    # ambient gives LN[255] + LN2 = 25536, and 25536 >> 8 = 99
    h = histogram({62: 255})
    echo = m.range_zone(h, 255, 8, 0, 0, True, ZERO_WALK, 0)
    assert echo.valid and echo.sat and echo.peak == 30 and echo.amb == 0
    assert echo.r[30] == m.LN[255] + m.LN2 == 25536
    assert echo.conf == 99


# Whole line


LINE_EVENTS = """\
cfg num_ch 1
cfg spads 4
cfg win_max 32
cfg zones 1
cfg kc 2
cfg kf 4
cfg period 960
cfg n 2
cfg window 8
cfg holdoff 8
cfg blank 0
cfg boxcar 1
cfg cfar_k 48
cfg min_sep 16
ch 0 7 100 0
{walk}
shot 0
hit 0 0 900
hit 0 1 900
hit 0 0 50   # before the gate
shot 1
hit 0 1 900
hit 0 0 903
shot 2
hit 0 0 905
hit 0 1 905
shot 3
hit 0 1 905
hit 0 0 906
shot 4
hit 0 2 905
hit 0 3 905  # masked
shot 5
hit 0 0 905
hit 0 2 905
"""


@check
def small_line():
    # coarse accepts at 800 and 803, both coarse bin 100, zone base 740;
    # fine accepts at 805, 806, none, 805: zone bins 65, 66, 65
    text = LINE_EVENTS.format(walk="\n".join("walk %d 0" % i for i in range(32)))
    with tempfile.TemporaryDirectory() as tmp:
        events = os.path.join(tmp, "line.txt")
        expected = os.path.join(tmp, "expected.txt")
        with open(events, "w") as f:
            f.write(text)
        assert m.main(["clm_model.py", events, expected]) == 0
        lines = open(expected).read().split("\n")
    assert lines[0] == "zone 0 1 740"
    chist = [line for line in lines if line.startswith("chist ")]
    assert len(chist) == 96
    for w, line in enumerate(chist):
        word = 0x0000000200000000 if w == 12 else 0
        assert line == "chist 0 %d %016x" % (w, word)
    assert "guard 0 0 0" in lines
    assert [line for line in lines if line.startswith("fhist")] == ["fhist 0 0 65 2", "fhist 0 0 66 1"]
    # data bin 33: D = 4, h = 2, r = LN4 - LN2 = 2839; data bin 34: D = 2,
    # h = 1, r = 2839 as well, so p = 33 (lower bin); amb = 0;
    # den = 5678, num = 2839, off = 2839 * 256 // 5678 = 128
    # width 2, conf 2839 >> 8 = 11, range (805 << 8) + 128 = 206208
    beat = (1 << 54) | (206208 << 31) | (5678 << 14) | (2 << 7) | 11
    assert [line for line in lines if line.startswith("beat")] == ["beat %016x" % beat]
    # passed hits: two in every shot except shot 4, where SPAD 3 is masked;
    # the hit at 50 lies before the gate
    assert "singles 0 11" in lines
    assert "accepts 0 5" in lines
    value = float([line for line in lines if line.startswith("range_float")][0].split()[3])
    assert abs(value - 805.5) < 1e-9


def run_model(tmp, text, name="line"):
    events = os.path.join(tmp, name + ".txt")
    expected = os.path.join(tmp, name + ".exp")
    with open(events, "w") as f:
        f.write(text)
    assert m.main(["clm_model.py", events, expected]) == 0
    return open(expected).read().split("\n")


@check
def row_field_of_flash_row():
    # cfg row puts the row in every beat and changes nothing else
    walk = "\n".join("walk %d 0" % i for i in range(32))
    with tempfile.TemporaryDirectory() as tmp:
        plain = run_model(tmp, LINE_EVENTS.format(walk=walk), "plain")
        row0 = run_model(tmp, "cfg row 0\n" + LINE_EVENTS.format(walk=walk), "row0")
        row2 = run_model(tmp, LINE_EVENTS.format(walk=walk) + "cfg row 2\n", "row2")
    assert row0 == plain
    assert len(row2) == len(plain)
    for a, b in zip(plain, row2):
        if a.startswith("beat") or a.startswith("out"):
            assert int(b.split()[1], 16) == int(a.split()[1], 16) | (2 << 62)
            assert a.split()[2:] == b.split()[2:]
        else:
            assert a == b
    assert sum(1 for line in row2 if line.startswith("beat")) == 1
    assert sum(1 for line in row2 if line.startswith("out")) == 1


@check
def flash_shot_order():
    # four rows, KC 2, KF 3: row 1 takes line shots 1 and 5 (coarse) and
    # 9, 13 and 17 (fine), which are its own shots 0 to 4
    assert [m.flash_shot(k, 4, 2) for k in (1, 5, 9, 13, 17)] == [(1, j) for j in range(5)]
    assert [m.flash_shot(k, 4, 2)[0] for k in range(20)] == [0, 1, 2, 3] * 5
    assert m.flash_shot(7, 4, 2) == (3, 1) and m.flash_shot(8, 4, 2) == (0, 2)
    assert m.flash_shot(19, 4, 2) == (3, 4)
    # two rows, KC 1, KF 1: coarse 0, 1 then fine 2, 3
    assert [m.flash_shot(k, 2, 1) for k in range(4)] == [(0, 0), (1, 0), (0, 1), (1, 1)]
    per_row = m.split_flash_shots({0: [(0, 0, 5)], 3: [(1, 2, 7)], 6: []}, 2, 2, 2)
    assert per_row == [{0: [(0, 0, 5)], 3: []}, {1: [(1, 2, 7)]}]
    try:
        m.split_flash_shots({8: []}, 2, 2, 2)
    except ValueError:
        pass
    else:
        raise AssertionError("shot past the line accepted")


@check
def flash_line_of_two_rows():
    # the small line's hits on row 1 of a two-row flash line, with row 0's
    # pixel dark
    walk = [0] * 32
    with tempfile.TemporaryDirectory() as tmp:
        path = os.path.join(tmp, "line.txt")
        with open(path, "w") as f:
            f.write(LINE_EVENTS.format(walk="\n".join("walk %d 0" % i for i in range(32))))
        base_cfg, channels, _, shots = m.read_events(path)
    kc, kf = base_cfg["kc"], base_cfg["kf"]
    flash = {}
    for k, hits in shots.items():
        line_shot = 2 * k + 1 if k < kc else 2 * kc + 2 * (k - kc) + 1
        flash[line_shot] = hits
    per_row = m.split_flash_shots(flash, 2, kc, kf)
    assert per_row[0] == {} and per_row[1] == shots
    pixels = [{0: (7, 0, 0)}, channels]
    results = [m.simulate_line(base_cfg, pixels[row], walk, per_row[row]) for row in range(2)]
    beats = m.flash_beats(results, 1)
    expected = (1 << 62) | (1 << 54) | (206208 << 31) | (5678 << 14) | (2 << 7) | 11
    assert beats == [0, expected]
    assert results[0][0]["singles"] == 0 and results[1][0]["singles"] == 11


@check
def bad_event_file_fails():
    with tempfile.TemporaryDirectory() as tmp, contextlib.redirect_stderr(io.StringIO()) as err:
        events = os.path.join(tmp, "line.txt")
        with open(events, "w") as f:
            f.write("cfg num_ch 1\nbogus 1\n")
        assert m.main(["clm_model.py", events, os.path.join(tmp, "out")]) == 1
        assert "unknown line" in err.getvalue()
        with open(events, "w") as f:
            f.write("cfg num_ch 1\n")
        assert m.main(["clm_model.py", events, os.path.join(tmp, "out")]) == 1
        walk = "\n".join("walk %d 0" % i for i in range(32))
        with open(events, "w") as f:
            f.write("cfg row 4\n" + LINE_EVENTS.format(walk=walk))
        assert m.main(["clm_model.py", events, os.path.join(tmp, "out")]) == 1
        assert "row must be 0 to 3" in err.getvalue()


# Spatial coincidence


def row_grids(pixels, spads, points):
    """Passed hits of a row of pixels from (pixel, SPAD, gate bin) points."""
    grids = [np.zeros((spads, m.GATE_BINS), dtype=bool) for _ in range(pixels)]
    for c, s, g in points:
        grids[c][s, g] = True
    return grids


def spatial(points, pixels=2, spads=4, n=2, window=32, holdoff=8, sp_mode=1, sp_n=2, sp_win=0,
            t0s=None, masks=None):
    """Accepts of every pixel by the fast path, checked against the literal
    reading on the gate bins up to just past the last hit, where every
    accept and every flag that can confirm one lies."""
    t0s = t0s or [0] * pixels
    masks = masks or [(1 << spads) - 1] * pixels
    grids = row_grids(pixels, spads, points)
    args = (t0s, masks, spads, n, window, holdoff, sp_mode, sp_n, sp_win)
    fast = m.spatial_coinc(grids, *args)
    end = max([g for _, _, g in points] + [0]) + 16
    assert fast == m.spatial_literal([grid[:, :end] for grid in grids], *args), fast
    return fast


def spatial_events(num_ch, spads, shots, channels, **settings):
    """Settings, channels and shots of a one-shot line as read_events gives
    them, with KC 1 and KF 1."""
    cfg = dict(num_ch=num_ch, spads=spads, win_max=32, zones=1, kc=1, kf=1, period=960, n=2, window=8,
               holdoff=8, blank=0, boxcar=1, cfar_k=48, min_sep=16, row=0, sp_mode=1, sp_n=2, sp_win=0)
    cfg.update(settings)
    return m.clamp_config(cfg), channels, [0] * 32, shots


@check
def spatial_example_of_the_spec():
    # channel 0 fires at 1000 and 1002, and its neighbour's flag is set
    # from 1020 on by two SPADs at 1019 and 1020; no accept at 1002
    # (unconfirmed) or at 1020 (no own hit)
    own = [(0, 0, 1000), (0, 1, 1002)]
    neighbour = [(1, 0, 1019), (1, 1, 1020)]
    assert spatial(own + neighbour)[0] == []
    assert spatial(own + neighbour, sp_mode=0)[0] == [1002]
    # channel 0's own flag, 1002 to 1031, confirms the neighbour at 1020
    assert spatial(own + neighbour)[1] == [1020]


@check
def spatial_unconfirmed_position_spends_nothing():
    # 1002 is not confirmed, so the hits at 1000 and 1002 are still fresh
    # at 1025, where channel 0 fires again and the flag confirms
    points = [(0, 0, 1000), (0, 1, 1002), (0, 2, 1025), (1, 0, 1019), (1, 1, 1020)]
    assert spatial(points)[0] == [1025]
    # without the spatial rule 1002 accepts and spends both hits
    assert spatial(points, sp_mode=0)[0] == [1002]
    # with N 3 all three SPADs must be fresh at 1025
    assert spatial(points, n=3)[0] == [1025]
    assert spatial(points, n=3, sp_mode=0)[0] == [1025]
    points[2] = (0, 2, 1004)
    assert spatial(points, n=3, sp_mode=0)[0] == [1004]
    assert spatial(points, n=3)[0] == []
    # just after an accept the first confirmed own hit accepts, not the
    # first fresh one: 110 is not confirmed, so 112 accepts, and 110 counts
    points = [(0, 0, 100), (0, 1, 110), (0, 2, 112), (1, 0, 100), (1, 0, 112)]
    assert spatial(points, n=1, window=8, sp_n=1)[0] == [100, 112]
    assert spatial(points, n=1, window=8, sp_n=1, sp_mode=0)[0] == [100, 110]
    assert spatial(points, n=2, window=8, sp_n=1)[0] == [112]


@check
def spatial_window_reach():
    # N 1 and SP_N 1: a neighbour hit at t flags t to t + W - 1. With W 2
    # a flag lies in reach of g from t = g - SP_WIN - 1 to g + SP_WIN.
    g = 300
    for sp_win in (0, 3, 8):
        def accepts(t):
            return spatial([(0, 0, g), (1, 2, t)], n=1, window=2, sp_n=1, sp_win=sp_win)[0]
        assert accepts(g + sp_win) == [g], sp_win
        assert accepts(g + sp_win + 1) == [], sp_win
        assert accepts(g - sp_win - 1) == [g], sp_win
        assert accepts(g - sp_win - 2) == [], sp_win
    # a longer window keeps the flag W bins, so it confirms from further back
    assert spatial([(0, 0, g), (1, 2, g - 31 - 4)], n=1, window=32, sp_n=1, sp_win=4)[0] == [g]
    assert spatial([(0, 0, g), (1, 2, g - 32 - 4)], n=1, window=32, sp_n=1, sp_win=4)[0] == []


@check
def spatial_reach_at_the_gate_edges():
    # the confirmation reach is cut at both ends of the neighbour's gate
    last = m.GATE_BINS - 1
    assert spatial([(0, 0, 0), (1, 1, 2)], n=1, sp_n=1, sp_win=2)[0] == [0]
    assert spatial([(0, 0, 0), (1, 1, 3)], n=1, sp_n=1, sp_win=2)[0] == []
    assert spatial([(0, 0, last), (1, 1, last - 33)], n=1, sp_n=1, sp_win=2)[0] == [last]
    assert spatial([(0, 0, last), (1, 1, last - 34)], n=1, sp_n=1, sp_win=2)[0] == []


@check
def spatial_neighbour_skew():
    # channel 0 has a coincidence at 500 and its neighbour no flag, so
    # the coincidence survives only when the neighbour is not usable
    points = [(0, 0, 498), (0, 1, 500)]
    for other, usable in ((132, True), (133, False), (68, True), (67, False)):
        t0s = [100, other]
        assert m.neighbours(0, t0s, [15, 15], 4, 2) == ([1] if usable else [])
        assert spatial(points, t0s=t0s)[0] == ([] if usable else [500]), other
    # the same holds for channel 1, seen from the other side
    assert m.neighbours(1, [133, 100], [15, 15], 4, 2) == []
    assert m.neighbours(1, [132, 100], [15, 15], 4, 2) == [0]


@check
def spatial_neighbour_spad_count():
    # a neighbour with SP_N - 1 enabled SPADs is not usable, with SP_N it is
    points = [(0, 0, 498), (0, 1, 500)]
    for mask, usable in ((0b0011, False), (0b0111, True), (0b1011, True), (0xFFF0 | 0b0011, False)):
        assert m.neighbours(0, [0, 0], [15, mask], 4, 3) == ([1] if usable else [])
        assert spatial(points, sp_n=3, masks=[15, mask])[0] == ([] if usable else [500]), mask
    # a usable neighbour flags only from its passed hits: SPAD 2 masked
    # leaves two of three
    hits = [(0, 0, 498), (0, 1, 500), (1, 0, 500), (1, 1, 500), (1, 2, 500)]
    for mask, expected in ((0b0111, [500]), (0b1011, [])):
        cfg, chans, _, shots = spatial_events(2, 4, {0: hits}, {0: (15, 0, 0), 1: (mask, 0, 0)}, sp_n=3)
        assert m.shot_accepts(m.shot_table(shots[0]), cfg, chans)[1][0] == expected, mask


@check
def spatial_mode_two():
    # channel 1 of three, coincidence at 500, only channel 2 flags there
    points = [(1, 0, 499), (1, 1, 500), (2, 0, 500), (2, 3, 500)]
    assert spatial(points, pixels=3, sp_mode=1)[1] == [500]
    assert spatial(points, pixels=3, sp_mode=2)[1] == []
    # channel 0 not usable: one usable neighbour, so one confirmation
    for t0s, masks in (([40, 0, 0], None), ([0, 0, 0], [1, 15, 15])):
        assert m.confirmations_needed(1, t0s, masks or [15] * 3, 4, 2, 2) == 1
        assert spatial(points, pixels=3, sp_mode=2, t0s=t0s, masks=masks)[1] == [500]
    # both flag: accepted in either mode
    both = points + [(0, 1, 497), (0, 2, 499)]
    assert spatial(both, pixels=3, sp_mode=2)[1] == [500]
    assert spatial(both, pixels=3, sp_mode=1)[1] == [500]


@check
def spatial_edge_channels():
    # channels 0 and 2 of three have one neighbour, channel 1, and need it
    # in both modes
    edges = [(0, 0, 700), (0, 1, 701), (2, 2, 800), (2, 3, 801)]
    middle = [(1, 0, 695), (1, 1, 700), (1, 2, 796), (1, 3, 800)]
    for sp_mode in (1, 2):
        assert m.confirmations_needed(0, [0] * 3, [15] * 3, 4, sp_mode, 2) == 1
        assert m.confirmations_needed(2, [0] * 3, [15] * 3, 4, sp_mode, 2) == 1
        found = spatial(edges, pixels=3, sp_mode=sp_mode)
        assert found[0] == [] and found[2] == [], sp_mode
        found = spatial(edges + middle, pixels=3, sp_mode=sp_mode)
        assert found[0] == [701] and found[2] == [801], sp_mode


@check
def spatial_one_channel_line():
    # no neighbour, so m = 0 and the line is the N-of-M rule alone
    rng = np.random.default_rng(11)
    grid = rng.random((4, m.GATE_BINS)) < 0.01
    plain = m.coinc(grid, 2, 8, 8)
    assert len(plain) > 20
    for sp_mode in (1, 2):
        assert m.confirmations_needed(0, [0], [15], 4, sp_mode, 2) == 0
        assert m.spatial_coinc([grid], [0], [15], 4, 2, 8, 8, sp_mode, 2, 0) == [plain]


@check
def spatial_flag_ignores_neighbour_holdoff():
    # N 1, W 8, SP_N 3. The neighbour accepts at 500 without spatial, which
    # spends its hits at 501 and 505, but its raw flag counts all three
    # SPADs from 505 to 507. The neighbour itself has no accept with
    # spatial on, because channel 0 never raises a flag.
    neighbour = [(1, 0, 500), (1, 1, 501), (1, 2, 505)]
    assert spatial(neighbour, n=1, window=8, sp_n=3, sp_mode=0)[1] == [500]
    assert spatial(neighbour + [(0, 3, 506)], n=1, window=8, sp_n=3) == [[506], []]
    assert spatial(neighbour + [(0, 3, 504)], n=1, window=8, sp_n=3) == [[], []]
    assert spatial(neighbour + [(0, 3, 508)], n=1, window=8, sp_n=3) == [[], []]


@check
def spatial_flag_needs_passed_hits():
    # channel 1 starts its gate 20 bins later. Its hits before the gate
    # and below BLANK raise no flag, while the same hits passed do.
    channels = {0: (15, 0, 0), 1: (15, 20, 0)}
    early = [(0, 0, 3), (0, 1, 5)]
    late = [(0, 0, 103), (0, 1, 105)]
    cases = [
        (early, [(1, 0, 18), (1, 1, 19)], 0, []),  # gate bins -2 and -1
        (early, [(1, 0, 20), (1, 1, 21)], 0, [5]),  # gate bins 0 and 1
        (late, [(1, 0, 118), (1, 1, 119)], 100, []),  # gate bins 98 and 99, blanked
        (late, [(1, 0, 120), (1, 1, 121)], 100, [105]),  # gate bins 100 and 101
        (late, [(1, 0, 119), (1, 2, 121)], 100, []),  # one of two blanked
    ]
    for own, hits, blank, expected in cases:
        cfg, chans, _, shots = spatial_events(2, 4, {0: own + hits}, channels, blank=blank, window=32,
                                              sp_win=8)
        singles, accepts = m.shot_accepts(m.shot_table(shots[0]), cfg, chans)
        assert accepts[0] == expected, (hits, blank)
        assert singles[1] == sum(1 for _, _, t in hits if t - 20 >= blank)


@check
def spatial_compares_gate_bins():
    # T0 20 on channel 1 puts its hit at 1020 after the pulse in gate bin
    # 1000, where channel 0's coincidence lies
    channels = {0: (15, 0, 0), 1: (15, 20, 0)}
    own = [(0, 0, 999), (0, 1, 1000)]
    for t, expected in ((1020, [1000]), (1021, []), (1000, [])):
        cfg, chans, _, shots = spatial_events(2, 4, {0: own + [(1, 2, t)]}, channels, sp_n=1)
        assert m.shot_accepts(m.shot_table(shots[0]), cfg, chans)[1][0] == expected, t


@check
def spatial_matches_literal_reading():
    rng = random.Random(29)
    filtered = 0
    accepted = 0
    for trial in range(120):
        pixels = rng.choice([1, 2, 3, 5])
        spads = rng.choice([1, 4, 16])
        bins = 160
        draw = np.random.default_rng(trial)
        density = rng.choice([0.01, 0.05, 0.2, 0.5]) * draw.random()
        grids = [draw.random((spads, bins)) < density for _ in range(pixels)]
        t0s = [rng.choice([0, 10, 32, 33, 40]) for _ in range(pixels)]
        masks = [rng.randrange(1 << spads) for _ in range(pixels)]
        n = rng.randint(1, spads)
        window = rng.randint(2, 32)
        holdoff = rng.randint(8, 32)
        sp_mode = rng.randint(1, 2)
        sp_n = rng.randint(1, spads)
        sp_win = rng.randint(0, 8)
        args = (t0s, masks, spads, n, window, holdoff)
        fast = m.spatial_coinc(grids, *args, sp_mode, sp_n, sp_win)
        slow = m.spatial_literal(grids, *args, sp_mode, sp_n, sp_win)
        assert fast == slow, (trial, fast, slow)
        plain = m.spatial_coinc(grids, *args, 0, sp_n, sp_win)
        assert plain == [m.coinc(grid, n, window, holdoff) for grid in grids]
        filtered += plain != fast
        accepted += any(fast)
    # the comparison must have seen the rule act, and accepts survive it
    assert filtered >= 15 and accepted >= 60, (filtered, accepted)


@check
def spatial_settings_from_the_event_file():
    # the small line's channel is alone, so it is unchanged in any mode,
    # and a second channel with no hits filters every accept in mode 1
    walk = "\n".join("walk %d 0" % i for i in range(32))
    text = LINE_EVENTS.format(walk=walk)
    with tempfile.TemporaryDirectory() as tmp:
        plain = run_model(tmp, text, "plain")
        alone = run_model(tmp, text + "cfg sp_mode 2\ncfg sp_n 1\ncfg sp_win 8\n", "alone")
        pair = text.replace("cfg num_ch 1", "cfg num_ch 2")
        pair = pair.replace("ch 0 7 100 0", "ch 0 7 100 0\nch 1 f 100 0")
        off = run_model(tmp, pair, "off")
        on = run_model(tmp, pair + "cfg sp_mode 1\n", "on")
        path = os.path.join(tmp, "on.txt")
        assert [count[3] for count in s.shot_counts(path) if count[1] == 0] == [0] * 6
        assert [count[2] for count in s.shot_counts(path) if count[1] == 0] == [2, 2, 2, 2, 1, 2]
    assert alone == plain
    assert "accepts 0 5" in off and "singles 0 11" in off
    assert "accepts 0 0" in on and "singles 0 11" in on
    assert "zone 0 0 0" in on and "beat 0000000000000000" in on


def serve(script, requests):
    """Answers of a model's --serve process to the requests, in order."""
    path = os.path.join(os.path.dirname(os.path.abspath(__file__)), script)
    done = subprocess.run([sys.executable, path, "--serve"], input="".join(r + "\n" for r in requests),
                          capture_output=True, text=True, timeout=120, check=True)
    return done.stdout.split("\n")[:-1]


@check
def serve_answers_as_one_shot():
    # good and bad requests in one process give the one-shot files and
    # statuses, and a failure leaves the process serving
    walk = "\n".join("walk %d 0" % i for i in range(32))
    with tempfile.TemporaryDirectory() as tmp:
        good = os.path.join(tmp, "good.txt")
        row = os.path.join(tmp, "row.txt")
        bad = os.path.join(tmp, "bad.txt")
        with open(good, "w") as f:
            f.write(LINE_EVENTS.format(walk=walk))
        with open(row, "w") as f:
            f.write("cfg row 2\n" + LINE_EVENTS.format(walk=walk))
        with open(bad, "w") as f:
            f.write("cfg num_ch 1\nbogus 1\n")
        with contextlib.redirect_stderr(io.StringIO()):
            assert m.main(["clm_model.py", good, good + ".one"]) == 0
            assert m.main(["clm_model.py", row, row + ".one"]) == 0
            assert s.main(["clm_stat_model.py", "--shots", good, good + ".shots.one"]) == 0
        answers = serve("clm_model.py", [
            "%s %s.served" % (good, good), "%s %s.served" % (bad, bad), "%s %s.served" % (row, row),
            good, os.path.join(tmp, "missing.txt") + " x"])
        assert answers[0] == "OK" and answers[2] == "OK"
        assert answers[1].startswith("FAILED ") and "unknown line" in answers[1]
        assert answers[3].startswith("FAILED ") and answers[4].startswith("FAILED ")
        assert len(answers) == 5
        for path in (good, row):
            assert open(path + ".one", "rb").read() == open(path + ".served", "rb").read()
        answers = serve("clm_stat_model.py", ["--shots %s %s.shots.served" % (good, good), "--bogus", ""])
        assert answers[0] == "OK" and len(answers) == 3
        assert all(a.startswith("FAILED unknown request") for a in answers[1:])
        assert open(good + ".shots.one", "rb").read() == open(good + ".shots.served", "rb").read()


@check
def serve_tags_and_sizes():
    # a tagged request is answered with its tag, and a file whose size is
    # not the one written is refused before the model reads it
    walk = "\n".join("walk %d 0" % i for i in range(32))
    with tempfile.TemporaryDirectory() as tmp:
        good = os.path.join(tmp, "good.txt")
        with open(good, "w") as f:
            f.write(LINE_EVENTS.format(walk=walk))
        size = os.path.getsize(good)
        answers = serve("clm_model.py", [
            "@1 --bytes %s %d %s %s.a" % (good, size, good, good),
            "@2 --bytes %s %d %s %s.b" % (good, size + 1, good, good),
            "@3 --bytes %s" % good,
            "@4 %s %s.c" % (good, good)])
        assert answers[0] == "@1 OK" and answers[3] == "@4 OK"
        assert answers[1] == "@2 FAILED %s has %d bytes, %d were written" % (good, size, size + 1)
        assert answers[2].startswith("@3 FAILED --bytes needs")
        assert not os.path.exists(good + ".b")
        assert open(good + ".a", "rb").read() == open(good + ".c", "rb").read()
        answers = serve("clm_stat_model.py", ["@7 --bytes %s %d --shots %s %s.s" % (good, size, good, good)])
        assert answers == ["@7 OK"]


# Statistics


def write_line_results(path, channels, zones, chist=None, row=0):
    """Line results as the line model writes them, from per-channel
    (singles, accepts, [(valid, sat) per echo]) and optional coarse bins."""
    out = []
    for c in range(len(channels)):
        bins = chist[c] if chist else [0] * m.COARSE_BINS
        for w in range(m.WORDS):
            word = 0
            for k in range(m.WORD_BINS):
                word |= bins[m.WORD_BINS * w + k] << (8 * k)
            out.append("chist %d %d %016x" % (c, w, word))
    for c, (_, _, echoes) in enumerate(channels):
        assert len(echoes) == zones
        for z, (valid, sat) in enumerate(echoes):
            echo = m.Echo(valid=valid, sat=sat, range=100, intensity=5, width=2, conf=1)
            out.append("beat %016x" % m.pack_beat(c, z, echo, row))
    for c, (singles, accepts, _) in enumerate(channels):
        out.append("singles %d %d" % (c, singles))
        out.append("accepts %d %d" % (c, accepts))
    with open(path, "w") as f:
        f.write("\n".join(out) + "\n")


def run_stat(tmp, num_ch, zones, events, rows=None):
    path = os.path.join(tmp, "stat.evt")
    out = os.path.join(tmp, "stat.exp")
    with open(path, "w") as f:
        f.write("cfg num_ch %d\ncfg zones %d\n" % (num_ch, zones))
        if rows is not None:
            f.write("cfg rows %d\n" % rows)
        f.write("\n".join(events) + "\n")
    assert s.main(["clm_stat_model.py", path, out]) == 0
    states = {}
    for line in open(out):
        words = line.split()
        index = int(words[1])
        entry = states.setdefault(index, {"snap": {}, "thr": {}})
        if words[0] == "state":
            entry.update({words[k]: int(words[k + 1], 16 if words[k].startswith("alarm") else 10)
                          for k in range(2, len(words), 2)})
        elif words[0] == "snap":
            entry["snap"][int(words[2])] = tuple(int(v) for v in words[3:])
        elif words[0] == "thr":
            entry["thr"][int(words[2])] = tuple(int(v) for v in words[3:])
    return states


LIVE = (True, False)
LIVE_SAT = (True, True)
NONE = (False, False)
DEAD_SAT = (False, True)


@check
def stat_period_snapshots():
    # two channels, two zones, STAT_PERIOD 2: lines 1 and 2 make the first
    # period, line 3 starts the second and leaves the snapshot alone
    with tempfile.TemporaryDirectory() as tmp:
        lines = [
            [(10, 3, [LIVE, NONE]), (7, 0, [NONE, NONE])],
            [(20, 4, [LIVE_SAT, LIVE]), (1, 1, [DEAD_SAT, NONE])],
            [(5, 5, [NONE, NONE]), (2, 2, [LIVE, LIVE])],
        ]
        events = ["period 2 0xf"]
        for i, line in enumerate(lines):
            path = os.path.join(tmp, "line%d.exp" % i)
            write_line_results(path, line, 2)
            events.append("line " + path)
        states = run_stat(tmp, 2, 2, events)
    assert states[0]["periods"] == 0 and states[0]["snap"][0] == (0, 0, 0, 0)
    assert states[2]["end"] == 0 and states[2]["irq"] == 0
    assert states[3]["end"] == 1 and states[3]["irq"] == 1 and states[3]["periods"] == 1
    # channel 1: no valid echo in either line, one saturated invalid echo
    assert states[3]["snap"][0] == (30, 7, 0, 1)
    assert states[3]["snap"][1] == (8, 1, 2, 1)
    assert states[4]["end"] == 0 and states[4]["snap"] == states[3]["snap"]
    assert states[4]["periods"] == 1


@check
def stat_restart_and_stop():
    with tempfile.TemporaryDirectory() as tmp:
        paths = []
        for i in range(4):
            path = os.path.join(tmp, "line%d.exp" % i)
            write_line_results(path, [(i + 1, 1, [NONE])], 1)
            paths.append("line " + path)
        # two lines of a period of three, a restart, then a whole period
        events = ["period 3 0xf", paths[0], paths[1], "period 0x10003 0x1"]
        events += [paths[1], paths[2], paths[3]]
        # STAT_PERIOD 0 holds the counts at zero, with no snapshot or alarm
        events += ["thr 0 1 0xf", "period 0 0xf", paths[0], paths[1], paths[2]]
        states = run_stat(tmp, 1, 1, events)
    assert states[4]["period"] == 3 and states[4]["periods"] == 0
    assert states[7]["end"] == 1 and states[7]["snap"][0] == (9, 3, 3, 0)
    assert states[9]["period"] == 0
    assert states[12]["periods"] == 1 and states[12]["alarm_noret"] == 0
    assert all(states[i]["irq"] == 0 for i in (10, 11, 12))
    assert states[12]["snap"][0] == (9, 3, 3, 0)


@check
def stat_alarms():
    # channel 0 is dark in every line, channel 1 has two saturated echoes
    with tempfile.TemporaryDirectory() as tmp:
        path = os.path.join(tmp, "line.exp")
        write_line_results(path, [(0, 0, [NONE, NONE]), (40, 8, [LIVE_SAT, LIVE_SAT])], 2)
        line = "line " + path
        events = ["period 3 0xf", "thr 0 2 0xf", "thr 1 0x50000 0xc"]
        events += [line, line, line, line]
        # W1C with strobes: byte 1 only misses channel 0, then byte 0 clears it
        events += ["clear noret 0xffffffff 0x2", "clear noret 0x1 0x1", "clear sat 0x3 0xf"]
        events += [line, line, "thr 1 0x10000 0xf", line, line, line]
        states = run_stat(tmp, 2, 2, events)
    # NORET 1, 2: crossed in the second line; SAT 2, 4, 6: crossed in the third
    assert states[4]["alarm_noret"] == 0 and states[4]["irq"] == 0
    assert states[5]["alarm_noret"] == 1 and states[5]["irq"] == 1 and states[5]["end"] == 0
    assert states[6]["alarm_sat"] == 2 and states[6]["end"] == 1
    assert states[3]["thr"][1] == (0, 5)
    # set across the period end, and no new crossing of NORET in the next
    # line, where the count is back at 1
    assert states[7]["alarm_noret"] == 1 and states[7]["irq"] == 0
    assert states[8]["alarm_noret"] == 1
    assert states[9]["alarm_noret"] == 0
    assert states[10]["alarm_sat"] == 0
    # after the clear, the second line of that period crosses again, while
    # SAT, at 2, 4 and 6, does not reach 5 until the third
    assert states[11]["alarm_noret"] == 1 and states[11]["irq"] == 1
    assert states[11]["alarm_sat"] == 0 and states[11]["end"] == 0
    assert states[12]["alarm_sat"] == 2 and states[12]["end"] == 1
    # SAT threshold 1 is crossed in the first line of the next period, and
    # NORET in the second, each with its bit still set, so no new bit rises.
    # A crossing in the line that ends a period is not flagged.
    assert states[13]["thr"][1] == (0, 1)
    assert states[14]["alarm_sat"] == 2 and states[14]["irq"] == 1 and states[14]["recross"] == 1
    assert states[15]["alarm_noret"] == 1 and states[15]["irq"] == 1 and states[15]["recross"] == 1
    assert states[16]["end"] == 1 and states[16]["recross"] == 0


@check
def stat_counts_wrap():
    stats = s.Statistics(1)
    stats.write_period(2, 0xF)
    big = s.LineStats([(1 << 42) - 1], [(1 << 35) - 1], [1], [3], [0])
    one = s.LineStats([2], [2], [0], [0], [0])
    stats.line(big)
    assert stats.line(one)[0]
    assert stats.snapshot["singles"] == [1] and stats.snapshot["accepts"] == [1]
    stats.write_period(1, 0xF)
    for _ in range(65535):
        stats.line(one)
    assert stats.periods == 0


@check
def stat_ambient_matches_zone_decision():
    rng = random.Random(7)
    with tempfile.TemporaryDirectory() as tmp:
        for zones in (1, 2, 3):
            chist = [[rng.choice((0, 0, 1, 2, rng.randint(0, 255))) for _ in range(m.COARSE_BINS)]
                     for _ in range(2)]
            path = os.path.join(tmp, "line.exp")
            write_line_results(path, [(0, 0, [NONE] * zones)] * 2, zones, chist)
            line = s.read_line_results(path, 2, zones)
            for c in range(2):
                assert line.ambient[c] == m.zone_decision(chist[c], zones, 2, 0x30, 16).a8


@check
def stat_bad_files_fail():
    with tempfile.TemporaryDirectory() as tmp, contextlib.redirect_stderr(io.StringIO()) as err:
        path = os.path.join(tmp, "line.exp")
        events = os.path.join(tmp, "stat.evt")
        out = os.path.join(tmp, "stat.exp")
        # beats out of channel order
        write_line_results(path, [(1, 1, [NONE]), (1, 1, [LIVE])], 1)
        lines = open(path).read().split("\n")
        first = next(i for i, line in enumerate(lines) if line.startswith("beat"))
        lines[first], lines[first + 1] = lines[first + 1], lines[first]
        open(path, "w").write("\n".join(lines))
        with open(events, "w") as f:
            f.write("cfg num_ch 2\ncfg zones 1\nperiod 1 0xf\nline %s\n" % path)
        assert s.main(["clm_stat_model.py", events, out]) == 1
        assert "is row 0 channel 1 echo 0" in err.getvalue()
        with open(events, "w") as f:
            f.write("cfg num_ch 2\ncfg zones 1\nthr 2 1 0xf\n")
        assert s.main(["clm_stat_model.py", events, out]) == 1
        with open(events, "w") as f:
            f.write("cfg num_ch 2\nperiod 1 0xf\n")
        assert s.main(["clm_stat_model.py", events, out]) == 1


@check
def stat_counter_widths_hold_a_full_period():
    # 65535 lines of 510 shots, every SPAD in every gate bin, one accept a
    # cycle at holdoff 8, every echo saturated in three zones
    assert 65535 * 510 * 16 * m.GATE_BINS < 1 << s.SINGLES_BITS
    assert 65535 * 510 * m.COARSE_BINS < 1 << s.ACCEPTS_BITS
    assert 65535 < 1 << s.NORET_BITS
    assert 65535 * 3 < 1 << s.SAT_BITS
    grid = np.ones((16, m.GATE_BINS), dtype=bool)
    assert len(m.coinc(grid, 1, 8, 8)) == m.COARSE_BINS


@check
def stat_flash_line_by_hand():
    # four rows of two channels and two zones, STAT_PERIOD 1
    rows = [
        [(10, 3, [LIVE, NONE]), (7, 0, [NONE, NONE])],
        [(20, 4, [LIVE_SAT, LIVE]), (1, 1, [DEAD_SAT, NONE])],
        [(5, 5, [NONE, NONE]), (2, 2, [LIVE, LIVE])],
        [(0, 0, [NONE, DEAD_SAT]), (3, 1, [NONE, NONE])],
    ]
    flat = [1] * m.COARSE_BINS
    empty = [0] * m.COARSE_BINS
    with tempfile.TemporaryDirectory() as tmp:
        paths = []
        for r, channels in enumerate(rows):
            path = os.path.join(tmp, "row%d.exp" % r)
            # row 0 channel 1 and row 3 channel 0 see a flat ambient
            chist = [flat if r == 3 else empty, flat if r == 0 else empty]
            write_line_results(path, channels, 2, chist, r)
            paths.append(path)
        line = s.read_line_results(paths, 2, 2)
        # channel 0: rows 2 and 3 have no valid echo, SAT in rows 1 and 3;
        # channel 1: rows 0, 1 and 3 have none, SAT in row 1
        assert line.singles == [35, 13] and line.accepts == [12, 4]
        assert line.noret == [2, 3] and line.sat == [2, 1]
        # the ambient is the last row's decision: flat ones give 255
        assert line.ambient == [255, 0]
        events = ["period 1 0xf", "thr 0 3 0xf", "thr 1 0x30003 0xf", "line " + " ".join(paths)]
        states = run_stat(tmp, 2, 2, events, rows=4)
        assert states[4]["end"] == 1 and states[4]["periods"] == 1
        assert states[4]["snap"] == {0: (35, 12, 2, 2), 1: (13, 4, 3, 1)}
        # NORET 3 of channel 1 meets its threshold of 3, channel 0's 2 does not
        assert states[4]["alarm_noret"] == 2 and states[4]["alarm_sat"] == 0

        # rows out of order, fewer or more rows than the build has, a flash
        # row file given as a line-mode line
        with contextlib.redirect_stderr(io.StringIO()) as err:
            bad = os.path.join(tmp, "bad.evt")
            out = os.path.join(tmp, "bad.exp")
            for text, message in (
                    ("cfg rows 4\nline %s\n" % " ".join([paths[1], paths[0]] + paths[2:]), "expected row 0"),
                    ("cfg rows 4\nline %s\n" % " ".join(paths[:3]), "a line of 3 rows"),
                    ("cfg rows 2\nline %s\n" % " ".join(paths), "a line of 4 rows"),
                    ("cfg rows 4\nline %s\n" % paths[2], "expected row 0"),
                    ("cfg rows 5\n", "rows must be 1 to 4")):
                with open(bad, "w") as f:
                    f.write("cfg num_ch 2\ncfg zones 2\nperiod 1 0xf\n" + text)
                assert s.main(["clm_stat_model.py", bad, out]) == 1
                assert message in err.getvalue(), message

        # the ambient of each row's decision, one file at a time
        amb = os.path.join(tmp, "amb.txt")
        assert s.main(["clm_stat_model.py", "--ambient", "2", "2", amb] + paths) == 0
        assert open(amb).read().split("\n")[:8] == [
            "ambient 0 0", "ambient 1 255", "ambient 0 0", "ambient 1 0",
            "ambient 0 0", "ambient 1 0", "ambient 0 255", "ambient 1 0"]


@check
def stat_counter_limits_with_rows():
    # ROW_BITS is 0, 1, 2, 2 for one to four rows
    base = {"singles": 42, "accepts": 35, "noret": 16, "sat": 18}
    for rows, extra in ((1, 0), (2, 1), (3, 2), (4, 2)):
        assert s.widths(rows) == {kind: bits + extra for kind, bits in base.items()}
    # a period of 65535 flash lines of four rows at 510 shots per pixel,
    # every SPAD in every gate bin, one accept a cycle, every echo
    # saturated in three zones, and no valid echo anywhere: each count
    # needs the two added bits and fits in them
    four = s.widths(4)
    full = {"singles": 65535 * 510 * 4 * 16 * m.GATE_BINS, "accepts": 65535 * 510 * 4 * m.COARSE_BINS,
            "noret": 65535 * 4, "sat": 65535 * 4 * 3}
    for kind, count in full.items():
        assert 1 << base[kind] <= count < 1 << four[kind], kind
    # one flash line at KC = KF = 255 in full sunlight (FM-2)
    grid = np.ones((16, m.GATE_BINS), dtype=bool)
    line_singles = 4 * 510 * int(grid.sum())
    line_accepts = 4 * 510 * len(m.coinc(grid, 1, 8, 8))
    assert line_singles == 200540160 and line_accepts == 1566720
    # the counters wrap at the wider widths, and only there
    stats = s.Statistics(1, rows=4)
    stats.write_period(3, 0xF)
    stats.line(s.LineStats([(1 << 42) - 1], [(1 << 35) - 1], [(1 << 16) - 1], [(1 << 18) - 1], [0]))
    stats.line(s.LineStats([2], [2], [2], [2], [0]))
    assert stats.counts["singles"] == [(1 << 42) + 1] and stats.counts["accepts"] == [(1 << 35) + 1]
    assert stats.counts["noret"] == [(1 << 16) + 1] and stats.counts["sat"] == [(1 << 18) + 1]
    top = s.LineStats([(1 << 44) - (1 << 42) - 1], [(1 << 37) - (1 << 35) - 1], [(1 << 18) - (1 << 16) - 1],
                      [(1 << 20) - (1 << 18) - 1], [0])
    assert stats.line(top)[0]
    assert stats.snapshot == {"singles": [0], "accepts": [0], "noret": [0], "sat": [0]}
    one_row = s.Statistics(1)
    one_row.write_period(2, 0xF)
    one_row.line(s.LineStats([(1 << 42) - 1], [0], [0], [0], [0]))
    assert one_row.line(s.LineStats([2], [0], [0], [0], [0]))[0]
    assert one_row.snapshot["singles"] == [1]


@check
def stat_threshold_edges():
    # SAT jumps by two per line: threshold 2 is met exactly, 3 is passed
    # over in the second line, 0 and 0xffff never fire
    with tempfile.TemporaryDirectory() as tmp:
        path = os.path.join(tmp, "line.exp")
        channels = [(1, 1, [LIVE_SAT, LIVE_SAT])] * 4
        write_line_results(path, channels, 2)
        line = "line " + path
        events = ["period 4 0xf", "thr 0 0x20000 0xf", "thr 1 0x30000 0xf", "thr 2 0 0xf",
                  "thr 3 0xffffffff 0xf", line, line]
        states = run_stat(tmp, 4, 2, events)
    assert states[6]["alarm_sat"] == 1 and states[6]["irq"] == 1
    assert states[7]["alarm_sat"] == 3 and states[7]["recross"] == 0
    assert states[5]["thr"][3] == (0xFFFF, 0xFFFF)
    assert states[7]["alarm_noret"] == 0


@check
def stat_crossing_in_the_period_end():
    # the line that ends the period also crosses: the alarm and the
    # snapshot come together, and the next period starts from zero
    with tempfile.TemporaryDirectory() as tmp:
        path = os.path.join(tmp, "line.exp")
        write_line_results(path, [(3, 2, [NONE])], 1)
        line = "line " + path
        states = run_stat(tmp, 1, 1, ["period 2 0xf", "thr 0 2 0xf", line, line, line])
    assert states[3]["alarm_noret"] == 0 and states[3]["irq"] == 0
    assert states[4]["alarm_noret"] == 1 and states[4]["end"] == 1
    assert states[4]["irq"] == 1 and states[4]["snap"][0] == (6, 4, 2, 0)
    assert states[5]["end"] == 0 and states[5]["irq"] == 0


@check
def stat_period_write_bytes_and_order():
    with tempfile.TemporaryDirectory() as tmp:
        path = os.path.join(tmp, "line.exp")
        write_line_results(path, [(1, 1, [NONE]), (2, 0, [LIVE])], 1)
        line = "line " + path
        # a write to the undefined upper bytes keeps the value and restarts
        events = ["period 0x302 0xf", line, "period 0xabcd0000 0xc", line]
        # byte 1 alone gives a period of 2, and the write after the line
        # that ends it restarts a period that is already empty
        events += ["period 0xff00ff 0x2", line, line, "period 0x1 0xf", line]
        states = run_stat(tmp, 2, 1, events)
    assert states[1]["period"] == 0x302
    assert states[3]["period"] == 0x302 and states[4]["end"] == 0
    assert states[5]["period"] == 2 and states[6]["end"] == 0
    assert states[7]["end"] == 1 and states[7]["periods"] == 1
    assert states[7]["snap"] == {0: (2, 2, 2, 0), 1: (4, 0, 0, 0)}
    assert states[8]["period"] == 1 and states[8]["periods"] == 1
    assert states[9]["end"] == 1 and states[9]["snap"][0] == (1, 1, 1, 0)


@check
def stat_clear_ignores_missing_channels():
    with tempfile.TemporaryDirectory() as tmp:
        path = os.path.join(tmp, "line.exp")
        write_line_results(path, [(0, 0, [NONE])] * 3, 1)
        line = "line " + path
        events = ["period 1 0xf", "thr 0 1 0xf", "thr 2 1 0xf", line,
                  "clear noret 0xfffffff8 0xf", "clear noret 0x4 0xe", "clear noret 0x5 0x1"]
        states = run_stat(tmp, 3, 1, events)
    assert states[4]["alarm_noret"] == 5
    assert states[5]["alarm_noret"] == 5 and states[6]["alarm_noret"] == 5
    assert states[7]["alarm_noret"] == 0


@check
def stat_reset_clears_everything():
    with tempfile.TemporaryDirectory() as tmp:
        path = os.path.join(tmp, "line.exp")
        write_line_results(path, [(4, 4, [DEAD_SAT])], 1)
        states = run_stat(tmp, 1, 1, ["period 1 0xf", "thr 0 0x10001 0xf", "line " + path, "reset"])
    assert states[3]["alarm_noret"] == 1 and states[3]["alarm_sat"] == 1
    assert states[4] == {"snap": {0: (0, 0, 0, 0)}, "thr": {0: (0, 0)}, "period": 0, "periods": 0,
                         "alarm_noret": 0, "alarm_sat": 0, "end": 0, "irq": 0, "recross": 0}


@check
def stat_shot_counts_of_small_line():
    # per shot: 2, 2, 2, 2, 1 (SPAD 3 masked) and 2 passed hits; one
    # accept in every shot but the fourth fine one
    text = LINE_EVENTS.format(walk="\n".join("walk %d 0" % i for i in range(32)))
    with tempfile.TemporaryDirectory() as tmp:
        events = os.path.join(tmp, "line.txt")
        out = os.path.join(tmp, "shots.txt")
        with open(events, "w") as f:
            f.write(text)
        assert s.main(["clm_stat_model.py", "--shots", events, out]) == 0
        lines = open(out).read().split("\n")
    assert lines[:6] == ["shot 0 0 2 1", "shot 1 0 2 1", "shot 2 0 2 1", "shot 3 0 2 1",
                         "shot 4 0 1 0", "shot 5 0 2 1"]


@check
def stat_ambient_of_several_lines():
    # a flat histogram of ones: ZONES 2 drops four words of 8, rem = 736,
    # a8 = 736 * 22795 >> 16 = 255; an empty one gives 0
    with tempfile.TemporaryDirectory() as tmp:
        flat = os.path.join(tmp, "flat.exp")
        empty = os.path.join(tmp, "empty.exp")
        out = os.path.join(tmp, "amb.txt")
        write_line_results(flat, [(0, 0, [NONE, NONE])] * 2, 2, [[1] * m.COARSE_BINS, [0] * m.COARSE_BINS])
        write_line_results(empty, [(0, 0, [NONE, NONE])] * 2, 2)
        assert s.main(["clm_stat_model.py", "--ambient", "2", "2", out, flat, empty]) == 0
        assert open(out).read().split("\n")[:4] == ["ambient 0 255", "ambient 1 0", "ambient 0 0",
                                                     "ambient 1 0"]


# Tables of the specification


@check
def ln_table_and_ambient_reciprocals():
    assert m.LN[0] == 0 and m.LN[1] == 0
    assert m.LN2 == round(4096 * math.log(2)) == 2839
    assert all(m.LN[n] == round(4096 * math.log(n)) for n in range(1, 256))
    assert m.LN[255] == 22697
    for zones, value in ((1, 22310), (2, 22795), (3, 23302)):
        assert m.AMB_RECIP[zones] == round(2**24 / (768 - 16 * zones)) == value


@check
def saturated_bin_is_ln_2d():
    # D = 20 live shots all detected: r = LN[20] + LN2, which is ln(40)
    h = histogram({50: 20})
    _, r, sat = m.pileup(h, 20, 8)
    assert sat[18] and r[18] == m.LN[20] + m.LN2
    assert abs(r[18] - 4096 * math.log(40)) < 1
    echo = m.range_zone(h, 20, 8, 0, 0, True, ZERO_WALK, 0)
    assert echo.valid and echo.sat and echo.peak == 18


# Blooming suppression


def echo(inten, rng=0, sat=False, valid=True):
    return m.Echo(valid=valid, sat=sat, range=rng, intensity=inten)


def dark(zones=1):
    return [m.Echo() for _ in range(zones)]


def row_of(num_ch, placed, zones=1):
    """Echoes of one row, dark except the channels given, each a list of
    slots or one echo for slot 0."""
    row = [dark(zones) for _ in range(num_ch)]
    for c, slots in placed.items():
        slots = slots if isinstance(slots, list) else [slots]
        row[c] = slots + dark(zones - len(slots))
    return row


def marked(row, radius=1, shift=2, tol=4, src_min=0x8000):
    marks = m.bloom_marks(row, radius, shift, tol, src_min)
    return sorted((c, z) for c, slots in enumerate(marks) for z, mark in enumerate(slots) if mark)


def bloom_cfg(mode, radius=1, shift=2, tol=4, src_min=0x8000):
    return {"bl_mode": mode, "bl_radius": radius, "bl_shift": shift, "bl_tol": tol,
            "bl_src_min": src_min}


def ranged_beats(row):
    return [m.pack_beat(c, z, e) for c, slots in enumerate(row) for z, e in enumerate(slots)]


R = 1000 << 8


@check
def bloom_chain_of_the_spec():
    # 8 saturated at 4000, then 600, 250 and 100, one radius, shift 1,
    # source floor 200: 9 by 8 (1200 < 4000), 10 by 9 (500 < 600), 11 by 10
    # (200 < 250); 11 is no source and 8 has no brighter neighbour
    row = row_of(16, {8: echo(4000, R, sat=True), 9: echo(600, R), 10: echo(250, R),
                      11: echo(100, R)})
    assert marked(row, 1, 1, 4, 200) == [(9, 0), (10, 0), (11, 0)]
    beats = ranged_beats(row)
    valid = 1 << m.VALID_SHIFT
    one = m.bloom_beats(beats, row, bloom_cfg(1, 1, 1, 4, 200))
    assert [t for _, t in one] == [int(c in (9, 10, 11)) for c in range(16)]
    assert [b for b, _ in one] == beats
    two = m.bloom_beats(beats, row, bloom_cfg(2, 1, 1, 4, 200))
    assert [t for _, t in two] == [int(c in (9, 10, 11)) for c in range(16)]
    for c, (beat, _) in enumerate(two):
        if c in (9, 10, 11):
            assert beats[c] & valid and beat == beats[c] & ~valid
        else:
            assert beat == beats[c]
    # range and intensity stay in a cleared beat
    assert (two[9][0] >> m.INTEN_SHIFT) & 0x1FFFF == 600
    assert m.wrap_signed(two[9][0] >> m.RANGE_SHIFT, 22) == R
    off = m.bloom_beats(beats, row, bloom_cfg(0, 1, 1, 4, 200))
    assert off == [(b, 0) for b in beats]


@check
def bloom_edge_channels():
    # the edge channels have neighbours on one side, and channels do not wrap
    row = row_of(16, {0: echo(10, R), 1: echo(50000, R), 14: echo(50000, R), 15: echo(10, R)})
    assert marked(row) == [(0, 0), (15, 0)]
    row = row_of(16, {0: echo(50000, R), 15: echo(10, R)})
    assert marked(row, radius=2) == []
    row = row_of(16, {15: echo(50000, R), 0: echo(10, R), 1: echo(10, R)})
    assert marked(row, radius=2) == []


@check
def bloom_radius_two():
    row = row_of(16, {c: echo(100, R) for c in range(2, 9)})
    row[5] = [echo(50000, R)]
    assert marked(row, radius=1) == [(4, 0), (6, 0)]
    assert marked(row, radius=2) == [(3, 0), (4, 0), (6, 0), (7, 0)]
    # radius 2 on the edge: channel 0 is two away from 2, and 1 one away
    row = row_of(4, {0: echo(100, R), 1: echo(100, R), 2: echo(50000, R), 3: echo(100, R)})
    assert marked(row, radius=2) == [(0, 0), (1, 0), (3, 0)]
    assert marked(row, radius=1) == [(1, 0), (3, 0)]


@check
def bloom_range_tolerance():
    # 256 * BL_TOL apart is marked, one range fraction more is not, on
    # either side
    for tol in (0, 1, 4, 255):
        for sign in (1, -1):
            at = row_of(3, {1: echo(50000, R), 0: echo(10, R + sign * 256 * tol),
                            2: echo(10, R + sign * (256 * tol + 1))})
            assert marked(at, tol=tol) == [(0, 0)], (tol, sign)


@check
def bloom_signed_ranges():
    # ranges are signed, so -128 and +128 are 256 apart, and the ends of
    # the 22-bit range are far apart, not neighbours by wrapping
    row = row_of(2, {0: echo(50000, -128), 1: echo(10, 128)})
    assert marked(row, tol=1) == [(1, 0)]
    assert marked(row, tol=0) == []
    row = row_of(2, {0: echo(50000, -(1 << 21)), 1: echo(10, (1 << 21) - 1)})
    assert marked(row, tol=255) == []
    # through the beat fields as well
    row = row_of(2, {0: echo(50000, -(1 << 21)), 1: echo(10, -(1 << 21) + 256)})
    out = m.bloom_beats(ranged_beats(row), row, bloom_cfg(1, tol=1))
    assert [t for _, t in out] == [0, 1]


@check
def bloom_intensity_ratio():
    # exactly 2^BL_SHIFT times fainter is not marked, one count fainter is
    for shift in (1, 2, 5, 8):
        source = 300 << shift
        row = row_of(3, {1: echo(source, R, sat=True), 0: echo(300, R), 2: echo(299, R)})
        assert marked(row, shift=shift) == [(2, 0)], shift
    # the product is not limited to 17 bits
    row = row_of(2, {0: echo(0x1FFFF, R), 1: echo(0x1FF, R)})
    assert marked(row, shift=8, src_min=0) == [(1, 0)]
    row[1] = [echo(0x200, R)]
    assert marked(row, shift=8, src_min=0) == []


@check
def bloom_source_floor_and_sat():
    # a source needs SAT or BL_SRC_MIN, and a faint SAT echo is a source
    row = row_of(2, {0: echo(999, R), 1: echo(10, R)})
    assert marked(row, src_min=1000) == []
    assert marked(row, src_min=999) == [(1, 0)]
    row[0] = [echo(999, R, sat=True)]
    assert marked(row, src_min=0x1FFFF) == [(1, 0)]
    # an intensity of 0 is never fainter than 2^shift times anything
    row = row_of(2, {0: echo(0, R, sat=True), 1: echo(0, R)})
    assert marked(row, src_min=0) == []


@check
def bloom_equal_sources():
    row = row_of(3, {0: echo(40000, R, sat=True), 1: echo(40000, R, sat=True), 2: echo(100, R)})
    assert marked(row) == [(2, 0)]
    row = row_of(2, {0: echo(40000, R), 1: echo(40000, R)})
    assert marked(row, shift=1, src_min=0) == []


@check
def bloom_invalid_echoes():
    # an invalid echo is never marked and never a source, SAT or not
    row = row_of(3, {0: echo(0, 0, sat=True, valid=False), 1: echo(10, 0),
                     2: echo(0, 0, sat=True, valid=False)})
    assert marked(row, src_min=0) == []
    row = row_of(3, {0: echo(0, 0, valid=False), 1: echo(50000, 0), 2: echo(0, 0, valid=False)})
    assert marked(row, tol=255, src_min=0) == []
    beats = ranged_beats(row)
    assert [t for _, t in m.bloom_beats(beats, row, bloom_cfg(2, src_min=0))] == [0, 0, 0]


@check
def bloom_slots_and_own_pixel():
    # every slot of the neighbour counts, and one pixel's slots never mark
    # each other
    row = row_of(2, {0: [echo(5, R + 8000), echo(50000, R)], 1: [echo(10, R + 8000), echo(10, R)]},
                 zones=2)
    assert marked(row) == [(1, 1)]
    row = row_of(1, {0: [echo(50000, R), echo(10, R)]}, zones=2)
    assert marked(row, src_min=0) == []
    # the faint slot of a pixel is marked by a neighbour's source while its
    # bright slot stays a source for the other side
    row = row_of(3, {0: echo(50000, R), 1: [echo(10, R), echo(60000, R + 9000)], 2: echo(3, R + 9000)},
                 zones=2)
    assert marked(row) == [(1, 0), (2, 0)]


@check
def bloom_one_channel():
    row = row_of(1, {0: [echo(50000, R, sat=True), echo(1, R)]}, zones=2)
    assert marked(row, radius=2, src_min=0) == []
    beats = ranged_beats(row)
    assert m.bloom_beats(beats, row, bloom_cfg(2, 2, 1, 255, 0)) == [(b, 0) for b in beats]


@check
def bloom_clamp():
    cfg = dict(m.CFG_OPTIONAL, num_ch=1, spads=4, win_max=32, zones=1, kc=1, kf=1, period=960, n=1,
               window=8, holdoff=8, blank=0, boxcar=1, cfar_k=0, min_sep=16)
    for raw, want in (((3, 0, 0, 0x100, 0x20000), (2, 1, 1, 0, 0)),
                      ((2, 3, 9, 255, 0x1FFFF), (2, 2, 8, 255, 0x1FFFF)),
                      ((1, 2, 15, 7, 5), (1, 2, 8, 7, 5)),
                      ((0, 1, 8, 4, 0x8000), (0, 1, 8, 4, 0x8000))):
        cfg.update(zip(("bl_mode", "bl_radius", "bl_shift", "bl_tol", "bl_src_min"), raw))
        out = m.clamp_config(cfg)
        assert tuple(out[k] for k in ("bl_mode", "bl_radius", "bl_shift", "bl_tol",
                                      "bl_src_min")) == want, raw
    assert (m.CFG_OPTIONAL["bl_mode"], m.CFG_OPTIONAL["bl_radius"], m.CFG_OPTIONAL["bl_shift"],
            m.CFG_OPTIONAL["bl_tol"], m.CFG_OPTIONAL["bl_src_min"]) == (0, 1, 2, 4, 0x8000)


def bloom_events(num_ch, fine, settings, row=None):
    """Event file of one line with KC 2 and KF 8, one SPAD a channel and
    coincidence of one: channel c has a coarse hit at gate bin 1000 in both
    coarse shots, and in fine shot k a hit at 1000 + fine[c][k], or none
    for None."""
    lines = ["cfg num_ch %d" % num_ch, "cfg spads 1", "cfg win_max 32", "cfg zones 1",
             "cfg kc 2", "cfg kf 8", "cfg period 960", "cfg n 1", "cfg window 8", "cfg holdoff 8",
             "cfg blank 0", "cfg boxcar 2", "cfg cfar_k 48", "cfg min_sep 16"]
    if row is not None:
        lines.append("cfg row %d" % row)
    lines += ["cfg %s %d" % item for item in settings.items()]
    lines += ["ch %d 1 0 0" % c for c in range(num_ch)]
    lines += ["walk %d 0" % i for i in range(32)]
    for k in range(10):
        lines.append("shot %d" % k)
        for c in range(num_ch):
            if k < 2:
                if fine[c] is not None:
                    lines.append("hit %d 0 1000" % c)
            elif fine[c] is not None and fine[c][k - 2] is not None:
                lines.append("hit %d 0 %d" % (c, 1000 + fine[c][k - 2]))
    return "\n".join(lines) + "\n"


def outs(lines):
    return [(int(x.split()[1], 16), int(x.split()[2])) for x in lines if x.startswith("out")]


@check
def bloom_through_the_event_file():
    # channel 1 saturated (a hit in every fine shot), 0 and 2 with one fine
    # hit at the same bin: both are marked, and only the out lines change
    fine = [[0] + [None] * 7, [0] * 8, [0] + [None] * 7, None]
    with tempfile.TemporaryDirectory() as tmp:
        off = run_model(tmp, bloom_events(4, fine, {}), "off")
        on = run_model(tmp, bloom_events(4, fine, {"bl_mode": 2, "bl_shift": 1}), "on")
        raw = run_model(tmp, bloom_events(4, fine, {"bl_mode": 3, "bl_radius": 0, "bl_shift": 0}),
                        "raw")
    plain = [x for x in off if not x.startswith("out")]
    assert plain == [x for x in on if not x.startswith("out")]
    beats = [int(x.split()[1], 16) for x in off if x.startswith("beat")]
    assert outs(off) == [(b, 0) for b in beats]
    valid = 1 << m.VALID_SHIFT
    assert [b & valid != 0 for b in beats] == [True, True, True, False]
    assert (beats[1] >> m.SAT_SHIFT) & 1
    assert outs(on) == [(beats[0] & ~valid, 1), (beats[1], 0), (beats[2] & ~valid, 1), (beats[3], 0)]
    # mode 3 is mode 2, and radius and shift 0 are 1
    assert outs(raw) == outs(on)


@check
def bloom_rows_apart():
    # a flash line is modelled one row at a time, so the source of row 0
    # never marks row 1's pixel on the next channel
    with tempfile.TemporaryDirectory() as tmp:
        row0 = run_model(tmp, bloom_events(2, [[0] * 8, None], {"bl_mode": 1}, row=0), "row0")
        row1 = run_model(tmp, bloom_events(2, [None, [0] + [None] * 7], {"bl_mode": 1}, row=1),
                         "row1")
        both = run_model(tmp, bloom_events(2, [[0] * 8, [0] + [None] * 7], {"bl_mode": 1}, row=1),
                         "both")
    assert [t for _, t in outs(row0)] == [0, 0]
    assert [t for _, t in outs(row1)] == [0, 0]
    assert [t for _, t in outs(both)] == [0, 1]
    assert all((b >> m.ROW_SHIFT) == 1 for b, _ in outs(row1) + outs(both))


@check
def bloom_cases_file_matches_the_model():
    # every pixel of the generated case file gives its stated echo, and
    # the relations and marks of each case hold
    import bloom_cases as b
    cases = {}
    with open(b.CASES) as f:
        for line in f:
            words = line.split()
            if not words or words[0].startswith("#"):
                continue
            if words[0] == "case":
                name = words[1]
                cases[name] = (int(words[2]), int(words[3]), [])
                assert int(words[4]) > 0
            else:
                assert words[0] == "pixel" and len(words) == 6 + b.KF
                cases[name][2].append([int(w) for w in words[1:]])
    assert sorted(cases) == ["chain", "ratio1", "ratio2"]
    for name, (shift, floor, pixels) in cases.items():
        row = []
        for inten, sat, rng, _, ambient, *offsets in pixels:
            e = b.echo_of(ambient, offsets)
            assert (e.valid, e.intensity, int(e.sat), e.range) == (True, inten, sat, rng), name
            row.append([e])
        want = [(c, 0) for c, p in enumerate(pixels) if p[3]]
        if name.startswith("ratio"):
            source, exact, fainter = (p[0] for p in pixels)
            assert source == exact << shift and fainter == exact - 1 and floor == source
            # the source sits between the two others
            row = [row[1], row[0], row[2]]
            want = [(2, 0)]
        else:
            assert pixels[0][1] == 1 and floor == pixels[2][0] > pixels[3][0]
            assert all(pixels[i + 1][0] << shift < pixels[i][0] for i in range(3))
        assert marked(row, 1, shift, 4, floor) == want, name


def main():
    passed = 0
    failed = 0
    for function in CHECKS:
        try:
            function()
            passed += 1
        except Exception:
            failed += 1
            print("FAIL %s" % function.__name__)
            traceback.print_exc()
    print("%d passed, %d failed" % (passed, failed))
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
