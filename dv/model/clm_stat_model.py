#!/usr/bin/env python3
"""Reference model of the statistics periods, snapshots and alarms."""

import os
import sys
from dataclasses import dataclass

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
import clm_model  # noqa: E402

# Counter widths of a build with one row
SINGLES_BITS = 42
ACCEPTS_BITS = 35
NORET_BITS = 16
SAT_BITS = 18
PERIODS_BITS = 16
PERIOD_BITS = 16
THR_BITS = 16
AMBIENT_BITS = 24

KINDS = ("singles", "accepts", "noret", "sat")
WIDTHS = {"singles": SINGLES_BITS, "accepts": ACCEPTS_BITS, "noret": NORET_BITS, "sat": SAT_BITS}
ALARM_KINDS = ("noret", "sat")


def row_bits(rows):
    """ROW_BITS of a build: log2(ROWS) rounded up."""
    if not 1 <= rows <= clm_model.MAX_ROWS:
        raise ValueError("rows must be 1 to %d" % clm_model.MAX_ROWS)
    return (rows - 1).bit_length()


def widths(rows):
    """Counter and snapshot widths of a build with this many rows."""
    extra = row_bits(rows)
    return {kind: bits + extra for kind, bits in WIDTHS.items()}


@dataclass
class LineStats:
    """Per-channel counts of one line, as the period counters take them."""
    singles: list
    accepts: list
    noret: list
    sat: list
    ambient: list


def read_row_results(path, num_ch, zones, row=None):
    """Counts and beats of one row from the line model's expected results.
    With row given, every beat must carry it."""
    singles = [None] * num_ch
    accepts = [None] * num_ch
    words = [[None] * clm_model.WORDS for _ in range(num_ch)]
    beats = []
    with open(path) as f:
        for number, raw in enumerate(f, 1):
            line = raw.split()
            if not line:
                continue
            where = "%s:%d" % (path, number)
            kind = line[0]
            try:
                if kind in ("singles", "accepts") and len(line) == 3:
                    c = int(line[1])
                    if not 0 <= c < num_ch:
                        raise ValueError("channel out of range")
                    (singles if kind == "singles" else accepts)[c] = int(line[2])
                elif kind == "chist" and len(line) == 4:
                    c, w = int(line[1]), int(line[2])
                    if not (0 <= c < num_ch and 0 <= w < clm_model.WORDS):
                        raise ValueError("word out of range")
                    words[c][w] = int(line[3], 16)
                elif kind == "beat" and len(line) == 2:
                    beats.append(int(line[1], 16))
                elif kind not in ("zone", "guard", "fhist", "range_float", "out"):
                    raise ValueError("unknown line")
            except ValueError as exc:
                raise ValueError("%s: %s: %s" % (where, exc, raw.strip())) from None

    if len(beats) != num_ch * zones:
        raise ValueError("%s: %d beats, expected %d" % (path, len(beats), num_ch * zones))
    if row is None:
        row = (beats[0] >> clm_model.ROW_SHIFT) & 0x3
    noret = []
    sat = []
    ambient = []
    for c in range(num_ch):
        if singles[c] is None or accepts[c] is None:
            raise ValueError("%s: no counts for channel %d" % (path, c))
        if any(w is None for w in words[c]):
            raise ValueError("%s: coarse histogram of channel %d incomplete" % (path, c))
        valid = 0
        saturated = 0
        for z in range(zones):
            beat = beats[c * zones + z]
            beat_row = (beat >> clm_model.ROW_SHIFT) & 0x3
            chan = (beat >> clm_model.CHAN_SHIFT) & 0x1F
            echo = (beat >> clm_model.ECHO_SHIFT) & 0x3
            if beat_row != row or chan != c or echo != z:
                raise ValueError("%s: beat %d is row %d channel %d echo %d, expected row %d" %
                                 (path, c * zones + z, beat_row, chan, echo, row))
            valid += (beat >> clm_model.VALID_SHIFT) & 1
            saturated += (beat >> clm_model.SAT_SHIFT) & 1
        noret.append(1 if valid == 0 else 0)
        sat.append(saturated)
        bins = [(word >> (8 * k)) & 0xFF for word in words[c] for k in range(clm_model.WORD_BINS)]
        ambient.append(clm_model.ambient_a8(bins, zones) & ((1 << AMBIENT_BITS) - 1))
    return LineStats(singles, accepts, noret, sat, ambient)


def read_line_results(paths, num_ch, zones):
    """Counts of one line from the line model's expected results: one file
    in line mode, or one file per row of a flash line in row order, whose
    beats then make the line's record stream in pixel order. A channel's
    counts add up over the rows, so NORET counts its pixels without a valid
    echo, and its ambient is that of the last row's zone decision."""
    if isinstance(paths, str):
        paths = [paths]
    if not 1 <= len(paths) <= clm_model.MAX_ROWS:
        raise ValueError("a line needs 1 to %d result files, got %d" % (clm_model.MAX_ROWS, len(paths)))
    rows = [read_row_results(path, num_ch, zones, row) for row, path in enumerate(paths)]
    return LineStats(*[[sum(getattr(r, kind)[c] for r in rows) for c in range(num_ch)] for kind in KINDS],
                     ambient=rows[-1].ambient)


def merge_bytes(old, data, strobe, bits):
    """A register write with its byte strobes applied."""
    value = old
    for byte in range(4):
        if (strobe >> byte) & 1:
            value = (value & ~(0xFF << (8 * byte))) | (data & (0xFF << (8 * byte)))
    return value & ((1 << bits) - 1)


def strobe_mask(strobe):
    return sum(0xFF << (8 * byte) for byte in range(4) if (strobe >> byte) & 1)


class Statistics:
    """Register-visible state of the statistics of every channel."""

    def __init__(self, num_ch, rows=1):
        self.num_ch = num_ch
        self.rows = rows
        self.widths = widths(rows)
        self.reset()

    def reset(self):
        self.period = 0
        self.lines = 0
        self.counts = {kind: [0] * self.num_ch for kind in KINDS}
        self.snapshot = {kind: [0] * self.num_ch for kind in KINDS}
        self.periods = 0
        self.alarm = {kind: 0 for kind in ALARM_KINDS}
        self.threshold = {kind: [0] * self.num_ch for kind in ALARM_KINDS}

    def write_period(self, data, strobe):
        # any write restarts the period, whatever the value
        self.period = merge_bytes(self.period, data, strobe, PERIOD_BITS)
        self.lines = 0
        self.counts = {kind: [0] * self.num_ch for kind in KINDS}

    def write_threshold(self, chan, data, strobe):
        word = self.threshold["noret"][chan] | (self.threshold["sat"][chan] << THR_BITS)
        word = merge_bytes(word, data, strobe, 2 * THR_BITS)
        self.threshold["noret"][chan] = word & ((1 << THR_BITS) - 1)
        self.threshold["sat"][chan] = word >> THR_BITS

    def clear_alarm(self, kind, data, strobe):
        bits = data & strobe_mask(strobe) & ((1 << self.num_ch) - 1)
        self.alarm[kind] &= ~bits

    def line(self, stats):
        """Fold in a written line. Returns (period end, interrupt, re-crossing only)."""
        if self.period == 0:
            return False, False, False
        raised = False
        crossed_set = False
        for c in range(self.num_ch):
            for kind in KINDS:
                before = self.counts[kind][c]
                after = (before + getattr(stats, kind)[c]) & ((1 << self.widths[kind]) - 1)
                self.counts[kind][c] = after
                if kind not in ALARM_KINDS:
                    continue
                threshold = self.threshold[kind][c]
                if threshold == 0 or not before < threshold <= after:
                    continue
                if (self.alarm[kind] >> c) & 1:
                    crossed_set = True
                else:
                    self.alarm[kind] |= 1 << c
                    raised = True

        self.lines += 1
        end = self.lines == self.period
        if end:
            self.snapshot = {kind: list(self.counts[kind]) for kind in KINDS}
            self.counts = {kind: [0] * self.num_ch for kind in KINDS}
            self.lines = 0
            self.periods = (self.periods + 1) & ((1 << PERIODS_BITS) - 1)

        # A crossing on an alarm bit that is already set sets STAT by the
        # crossing rule, but raises no new bit. It is flagged for the tests.
        return end, end or raised or crossed_set, crossed_set and not (end or raised)


def _number(text):
    return int(text, 0)


def read_events(path):
    """Read a statistics event file, one item a line, ``#`` a comment:

    cfg num_ch N, cfg zones Z   required
    cfg rows R                  optional, the build's ROWS, 1 to 4, default 1;
                                sets the counter widths
    reset                       a reset
    period DATA STROBE          write of STAT_PERIOD
    thr C DATA STROBE           write of CH_ALARM[C]
    clear noret|sat DATA STROBE write of ALARM_NORET or ALARM_SAT
    line PATH...                a line written into the FIFO: one result file
                                of the line model in line mode, or ROWS of
                                them for a flash line, in row order

    DATA and STROBE are decimal, or hex with a 0x prefix.
    """
    cfg = {"rows": 1}
    events = []
    with open(path) as f:
        for number, raw in enumerate(f, 1):
            line = raw.split("#", 1)[0].split()
            if not line:
                continue
            where = "%s:%d" % (path, number)
            kind = line[0]
            try:
                if kind == "cfg" and len(line) == 3 and line[1] in ("num_ch", "zones", "rows"):
                    cfg[line[1]] = int(line[2])
                elif kind == "reset" and len(line) == 1:
                    events.append(("reset",))
                elif kind == "period" and len(line) == 3:
                    events.append(("period", _number(line[1]), _number(line[2])))
                elif kind == "thr" and len(line) == 4:
                    events.append(("thr", int(line[1]), _number(line[2]), _number(line[3])))
                elif kind == "clear" and len(line) == 4 and line[1] in ALARM_KINDS:
                    events.append(("clear", line[1], _number(line[2]), _number(line[3])))
                elif kind == "line" and len(line) >= 2:
                    events.append(("line", line[1:]))
                else:
                    raise ValueError("unknown line")
            except ValueError as exc:
                raise ValueError("%s: %s: %s" % (where, exc, raw.strip())) from None
    for name in ("num_ch", "zones"):
        if name not in cfg:
            raise ValueError("%s: missing cfg %s" % (path, name))
    if not 1 <= cfg["num_ch"] <= 32 or cfg["zones"] not in clm_model.AMB_RECIP:
        raise ValueError("%s: num_ch must be 1 to 32 and zones 1 to 3" % path)
    if not 1 <= cfg["rows"] <= clm_model.MAX_ROWS:
        raise ValueError("%s: rows must be 1 to %d" % (path, clm_model.MAX_ROWS))
    for event in events:
        if event[0] == "thr" and not 0 <= event[1] < cfg["num_ch"]:
            raise ValueError("%s: thr of channel %d" % (path, event[1]))
        if event[0] == "line" and len(event[1]) not in (1, cfg["rows"]):
            raise ValueError("%s: a line of %d rows in a build of %d" % (path, len(event[1]), cfg["rows"]))
    return cfg, events


def state_lines(index, stats, end, irq, recross):
    out = ["state %d period %d periods %d alarm_noret %x alarm_sat %x end %d irq %d recross %d" %
           (index, stats.period, stats.periods, stats.alarm["noret"], stats.alarm["sat"], end, irq,
            recross)]
    for c in range(stats.num_ch):
        out.append("snap %d %d %d %d %d %d" % (index, c, stats.snapshot["singles"][c],
                                               stats.snapshot["accepts"][c],
                                               stats.snapshot["noret"][c], stats.snapshot["sat"][c]))
        out.append("thr %d %d %d %d" % (index, c, stats.threshold["noret"][c],
                                        stats.threshold["sat"][c]))
    return out


def run_events(event_path, out_path):
    """State after the reset and after every event, in the order given."""
    cfg, events = read_events(event_path)
    stats = Statistics(cfg["num_ch"], cfg["rows"])
    out = state_lines(0, stats, 0, 0, 0)
    for index, event in enumerate(events, 1):
        end = irq = recross = False
        kind = event[0]
        if kind == "reset":
            stats.reset()
        elif kind == "period":
            stats.write_period(event[1], event[2])
        elif kind == "thr":
            stats.write_threshold(event[1], event[2], event[3])
        elif kind == "clear":
            stats.clear_alarm(event[1], event[2], event[3])
        else:
            line = read_line_results(event[1], cfg["num_ch"], cfg["zones"])
            end, irq, recross = stats.line(line)
        out.extend(state_lines(index, stats, int(end), int(irq), int(recross)))
    with open(out_path, "w") as f:
        f.write("\n".join(out) + "\n")
    return stats


def run_ambient(line_paths, num_ch, zones, out_path):
    """Ambient of every channel's zone decision of each result file, in the
    order given. Each row of a flash line has a zone decision of its own, so
    its result files are given one by one, in row order."""
    lines = [read_row_results(path, num_ch, zones) for path in line_paths]
    with open(out_path, "w") as f:
        for line in lines:
            f.write("".join("ambient %d %d\n" % (c, a) for c, a in enumerate(line.ambient)))
    return lines


def shot_counts(event_path):
    """Passed hits and accepts of every shot and channel of one line, as the
    SINGLES and ACCEPTS registers count them."""
    cfg, channels, _, shots = clm_model.read_events(event_path)
    counts = []
    for k in range(cfg["kc"] + cfg["kf"]):
        table = clm_model.shot_table(shots.get(k, []))
        singles, accepts = clm_model.shot_accepts(table, cfg, channels)
        for chan in range(cfg["num_ch"]):
            counts.append((k, chan, singles[chan], len(accepts[chan])))
    return counts


def run_shots(event_path, out_path):
    counts = shot_counts(event_path)
    with open(out_path, "w") as f:
        f.write("".join("shot %d %d %d %d\n" % count for count in counts))
    return counts


USAGE = ("usage: clm_stat_model.py EVENT_FILE OUT_FILE\n"
         "       clm_stat_model.py --ambient NUM_CH ZONES OUT_FILE LINE_RESULTS...\n"
         "       clm_stat_model.py --shots LINE_EVENTS OUT_FILE\n"
         "       clm_stat_model.py --serve\n")


def run_args(args):
    """Runs one command given by its arguments. False if they fit none."""
    if len(args) >= 5 and args[0] == "--ambient":
        run_ambient(args[4:], int(args[1]), int(args[2]), args[3])
    elif len(args) == 3 and args[0] == "--shots":
        run_shots(args[1], args[2])
    elif len(args) == 2:
        run_events(args[0], args[1])
    else:
        return False
    return True


def serve_args(args):
    if not run_args(args):
        raise ValueError("unknown request: %s" % " ".join(args))


def main(argv):
    if argv[1:] == ["--serve"]:
        return clm_model.serve(serve_args)
    try:
        if not run_args(argv[1:]):
            sys.stderr.write(USAGE)
            return 2
    except (OSError, ValueError) as exc:
        sys.stderr.write("clm_stat_model: %s\n" % exc)
        return 1
    return 0


if __name__ == "__main__":
    sys.exit(main(sys.argv))
