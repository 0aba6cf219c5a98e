#!/usr/bin/env python3
"""Draws the RTL lines for the mutation table and picks each one's fault."""

import argparse
import re
import subprocess
import sys
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
TABLE = Path(__file__).resolve().parent / "mutants.tsv"

# Units and the tests of their own testbench
UNITS = {
    "rtl/clm_fe.sv": "fe_align",
    "rtl/clm_coinc.sv": "coinc_straddle,coinc_dr1,coinc_wide,coinc_extremes,"
    "coinc_sunlight,coinc_random",
    "rtl/clm_chist.sv": "clm_chist_accum,clm_chist_full",
    "rtl/clm_peak.sv": "clm_peak_directed,clm_peak_random",
    "rtl/clm_peak_amb.sv": "clm_peak_directed,clm_peak_random",
    "rtl/clm_peak_sel.sv": "clm_peak_directed,clm_peak_random",
    "rtl/clm_fhist.sv": "fhist_counting",
    "rtl/clm_rng.sv": "rng_lane_ranging",
    "rtl/clm_rng_lane.sv": "rng_lane_ranging",
    "rtl/clm_rng_stage_a.sv": "rng_lane_ranging",
    "rtl/clm_rng_stage_b.sv": "rng_lane_ranging",
    "rtl/clm_seq.sv": "seq_schedule",
    "rtl/clm_out.sv": "out_stream",
    "rtl/clm_regs.sv": "regs_apb",
    "rtl/clm_regs_settings.sv": "regs_apb",
    "rtl/clm_regs_usable.sv": "regs_apb",
    "rtl/clm_dma.sv": "dma_unit",
    "rtl/clm_dma_read.sv": "dma_unit",
    "rtl/clm_dma_burst.sv": "dma_unit",
    "rtl/clm_dma_resp.sv": "dma_unit",
    "rtl/clm_stat.sv": "stat_unit",
}

PER_CLASS = 15

# Lines that only matter in one build, by the generate block they sit in
BLOCK_BUILD = {"g_empty": "ch1", "g_sp_single": "ch1"}
SEED_WORD = "clematis"

# Later draws, which only append rows for the named units. Each unit gets
# its own shuf per class on the draw's seed word, so a draw repeats exactly.
# Numbering starts at a fixed id, because the ids of rows that left the
# table are never given out again.
LATER_DRAWS = {
    "units": {
        "seed": "dtof",
        "first": 31,
        "counts": {
            "rtl/clm_coinc.sv": (1, 1),
            "rtl/clm_out.sv": (1, 1),
            "rtl/clm_dma.sv": (2, 2),
            "rtl/clm_stat.sv": (2, 2),
        },
    },
    # Only lines that flash mode added or rewrote since release 1.0. The
    # RAM wrappers and the top level have no testbench of their own, so they
    # run the tests of the units that hold them. The stacked branches of the
    # two-port RAM exist only where a bank passes 128 words, as in zones3.
    "flash": {
        "seed": "flash",
        "first": 44,
        "since": "19f5f57",
        "revised": True,
        "counts": {
            "rtl/clm_chist.sv": (1, 0),
            "rtl/clm_ram_1rw.sv": (1, 0),
            "rtl/clm_ram_1r1w.sv": (1, 0),
            "rtl/clm_regs.sv": (1, 0),
            "rtl/clm_rng_stage_a.sv": (1, 0),
            "rtl/clm_peak.sv": (1, 0),
            "rtl/clm_dma.sv": (1, 1),
            "rtl/clm_fhist.sv": (1, 2),
            "rtl/clm_out.sv": (1, 1),
            "rtl/clm_seq.sv": (1, 2),
            "rtl/clm_fe.sv": (0, 1),
            "rtl/clm_rng_stage_b.sv": (0, 1),
            "rtl/clm_stat.sv": (0, 1),
            "rtl/clm_top.sv": (0, 1),
        },
        "tests": {
            "rtl/clm_ram_1rw.sv": "clm_chist_accum,clm_chist_full",
            "rtl/clm_ram_1r1w.sv": "out_stream,dma_unit",
            "rtl/clm_top.sv": "top_flash_line,top_flash_row",
        },
        "blocks": {
            "rtl/clm_ram_1r1w.sv": {"g_sel": "zones3", "g_mux": "zones3"},
        },
    },
    # Only lines that spatial coincidence added or rewrote. The top level
    # runs the spatial tests that reach its edge channels. The usable bits of
    # a single channel exist only in ch1.
    "spatial": {
        "seed": "spatial",
        "first": 64,
        "since": "6f34642",
        "revised": True,
        "counts": {
            "rtl/clm_spatial.sv": (6, 5),
            "rtl/clm_regs.sv": (2, 4),
            "rtl/clm_coinc.sv": (1, 1),
            "rtl/clm_top.sv": (1, 0),
        },
        "tests": {
            "rtl/clm_spatial.sv": "spatial_directed,spatial_random",
            "rtl/clm_coinc.sv": "coinc_straddle,coinc_dr1,coinc_wide,"
            "coinc_extremes,coinc_sunlight,coinc_random,coinc_confirm,"
            "coinc_own_hit",
            "rtl/clm_top.sv": "top_spatial_edge,top_spatial_skew",
        },
        "blocks": {
            "rtl/clm_regs.sv": {"g_sp_single": "ch1"},
        },
    },
    # Only lines of the spatial stage that its rewrite into whole-word
    # operations added or changed. It replaces the five rows whose lines the
    # rewrite removed, and its two control lines are all there are.
    "words": {
        "seed": "words",
        "first": 84,
        "since": "cd566a1",
        "revised": True,
        "counts": {
            "rtl/clm_spatial.sv": (2, 3),
        },
        "tests": {
            "rtl/clm_spatial.sv": "spatial_directed,spatial_random",
        },
    },
    # Only lines that blooming suppression added or rewrote since the commit
    # it was branched from. The register block's changed lines only select
    # and copy words, and those of the top level are ports, instances and
    # the text of its elaboration check, so neither has an eligible line.
    # The shares follow the pools, and clm_seq gets one control row of its
    # own. This draw also leaves out the logic under "// Assertions".
    "bloom": {
        "seed": "bloom",
        "first": 89,
        "since": "e62dd92",
        "revised": True,
        "check_labels": ("// Checks", "// Assertions"),
        "counts": {
            "rtl/clm_bloom.sv": (7, 4),
            "rtl/clm_regs_bloom.sv": (1, 3),
            "rtl/clm_out.sv": (1, 3),
            "rtl/clm_seq.sv": (1, 0),
            "rtl/clm_regs.sv": (0, 0),
            "rtl/clm_regs_settings.sv": (0, 0),
            "rtl/clm_top.sv": (0, 0),
        },
        "tests": {
            "rtl/clm_bloom.sv": "bloom_directed,bloom_random",
            "rtl/clm_regs_bloom.sv": "regs_apb",
            "rtl/clm_out.sv": "out_final,out_stream",
        },
    },
    # Only lines that moving the write merge, the range limit and the
    # staging of the register files into clm_regs_pkg added or rewrote. The
    # package is new, so all its lines count, and this draw also reads the
    # functions of a package. The lines that carried m101, m110 and m115
    # along are left out, because those rows already hold their faults. The
    # three control lines left are all there are, so the draw takes every
    # eligible line.
    "shared": {
        "seed": "shared",
        "first": 119,
        "since": "e087fc9",
        "revised": True,
        "packages": True,
        "moved": ("m101", "m110", "m115"),
        "check_labels": ("// Checks", "// Assertions"),
        "counts": {
            "rtl/clm_regs_pkg.sv": (3, 1),
            "rtl/clm_regs_bloom.sv": (0, 3),
            "rtl/clm_regs_settings.sv": (0, 0),
            "rtl/clm_regs.sv": (0, 0),
        },
        "tests": {
            "rtl/clm_regs_pkg.sv": "regs_apb",
            "rtl/clm_regs_bloom.sv": "regs_apb",
        },
    },
    # Only lines that the registered idle flag of blooming suppression added
    # or rewrote since release 1.3. It has one eligible line.
    "idle": {
        "seed": "idle",
        "first": 129,
        "since": "e087fc9",
        "revised": True,
        "check_labels": ("// Checks", "// Assertions"),
        "counts": {
            "rtl/clm_bloom.sv": (1, 0),
        },
        "tests": {
            "rtl/clm_bloom.sv": "bloom_directed,bloom_random",
        },
    },
    # Only lines that the restart of a counted run on an EN rise in its last
    # line added or rewrote in the sequencer.
    "restart": {
        "seed": "restart",
        "first": 130,
        "since": "ccefb8c",
        "revised": True,
        "check_labels": ("// Checks", "// Assertions"),
        "counts": {
            "rtl/clm_seq.sv": (4, 1),
        },
        "tests": {
            "rtl/clm_seq.sv": "seq_schedule",
        },
    },
}

HEADER = """\
# Deliberate test bugs for mutation testing. Every row is a one-line fault
# that dv/mutants/run.py applies to a copy of the tree under build/mutants/,
# never to the design itself. Drawn by dv/mutants/draw.py.
# id\tunit\tline\tclass\toperator\told\tnew\ttest\tbuild
"""

DECL_WORDS = {
    "logic", "wire", "reg", "bit", "byte", "int", "integer", "shortint",
    "longint", "localparam", "parameter", "typedef", "genvar", "struct",
    "enum", "input", "output", "inout", "import", "automatic", "var",
    "function", "task", "endfunction", "endtask", "module", "endmodule",
    "package", "return_type"
}
STMT_WORDS = {"assign", "if", "else", "case", "casez", "unique", "priority",
              "return", "for", "default", "begin", "end", "always_ff",
              "always_comb", "always_latch", "initial"}
CONTROL_NAME = re.compile(
    r"valid|ready|_en\b|^en\b|enable|count|cnt|flag|state|busy|done|start|"
    r"stop|first|last|pending|active|fire|run|issue|ptr|wait|irq|req|ack|"
    r"full|empty|credit|inflight|served|pend|sel|err|clear|load|we\b|"
    r"_ok\b|free|grant|accept|hold|timer|beat|step|phase|mode|tick",
    re.IGNORECASE)
TOKEN = re.compile(
    r"\d+'[sS]?[bBdDhHoO][0-9a-fA-F_xXzZ?]+|'[01xzXZ]|\d+|[A-Za-z_]\w*|"
    r"::|<<<|>>>|<<=|>>=|===|!==|==|!=|<=|>=|<<|>>|&&|\|\||\+:|-:|\+\+|--|"
    r"->|\s+|.")
SIZED = re.compile(r"(\d+)'([sS]?)([bBdDhHoO])([0-9a-fA-F_]+)$")
BASES = {"b": 2, "d": 10, "h": 16, "o": 8}

OPERATORS = [
    "eq_ne", "lt_le", "gt_ge", "and_or", "add_sub", "invert", "const",
    "bit_flip", "drop_term", "swap_arms", "bitand_bitor", "shift_plus"
]


def strip_comments(lines):
    """Returns each line without comments and whether it sits in a block
    comment or a simulation-only region."""
    out = []
    in_block = False
    skip_depth = 0
    for raw in lines:
        text = raw
        if in_block:
            end = text.find("*/")
            if end < 0:
                out.append(("", True))
                continue
            text = " " * (end + 2) + text[end + 2:]
            in_block = False
        while "/*" in text:
            start = text.find("/*")
            end = text.find("*/", start + 2)
            if end < 0:
                text = text[:start]
                in_block = True
                break
            text = text[:start] + " " * (end + 2 - start) + text[end + 2:]
        text = text.split("//", 1)[0]
        word = text.strip()
        if word.startswith("`ifndef SYNTHESIS") or (
                skip_depth and word.startswith(("`ifdef", "`ifndef"))):
            skip_depth += 1
            out.append(("", True))
            continue
        if skip_depth:
            if word.startswith("`endif"):
                skip_depth -= 1
            out.append(("", True))
            continue
        out.append((text, False))
    return out


def tokens(text):
    return TOKEN.findall(text)


def depth_masks(toks):
    """Bracket depth of every token, so indices and widths are left alone."""
    depth = 0
    masks = []
    for tok in toks:
        if tok == "[":
            depth += 1
        masks.append(depth > 0)
        if tok == "]":
            depth -= 1
    return masks


def statement_split(toks):
    """Index of the first token after the assignment, or 0 for conditions."""
    words = [t for t in toks if not t.isspace()]
    if not words:
        return None
    first = words[0]
    if first in ("if", "case", "casez", "unique", "priority", "return",
                 "else", "end"):
        return 0
    depth = 0
    for i, tok in enumerate(toks):
        if tok in "([{":
            depth += 1
        elif tok in ")]}":
            depth -= 1
        elif depth == 0 and tok in ("=", "<="):
            return i + 1
        elif depth == 0 and tok in (";", "?"):
            break
    return 0


def is_declaration(words):
    if not words:
        return False
    if words[0] in DECL_WORDS:
        return True
    if words[0] in STMT_WORDS:
        return False
    # type name [dims] name  (a user type followed by a signal name)
    i = 1
    if i < len(words) and words[i] == "::":
        i += 2
    while i < len(words) and words[i] == "[":
        depth = 0
        while i < len(words):
            depth += words[i] == "["
            depth -= words[i] == "]"
            i += 1
            if depth == 0:
                break
    return (i < len(words) and re.fullmatch(r"[A-Za-z_]\w*", words[0])
            and re.fullmatch(r"[A-Za-z_]\w*", words[i]) is not None)


def literal_value(tok):
    match = SIZED.match(tok)
    if not match:
        return None
    width, signed, base, digits = match.groups()
    return int(width), signed, base.lower(), int(digits.replace("_", ""),
                                                  BASES[base.lower()])


def format_literal(width, signed, base, value):
    if base == "b":
        digits = format(value, "b")
    elif base == "h":
        digits = format(value, "x")
    elif base == "o":
        digits = format(value, "o")
    else:
        digits = str(value)
    return f"{width}'{signed}{base}{digits}"


def operand_end(toks, start, stops):
    """End of the operand that begins at start, at the same paren depth."""
    depth = 0
    i = start
    while i < len(toks):
        tok = toks[i]
        if tok in "([{":
            depth += 1
        elif tok in ")]}":
            if depth == 0:
                return i
            depth -= 1
        elif depth == 0 and (tok in stops or tok in (";", ",")):
            return i
        i += 1
    return i


def binary_at(toks, i):
    """True when the token at i is a binary operator, not a unary one."""
    j = i - 1
    while j >= 0 and toks[j].isspace():
        j -= 1
    if j < 0:
        return False
    prev = toks[j]
    return bool(re.fullmatch(r"[\w']+|[\)\]\}]", prev)) or prev[0].isdigit()


def mutate(text, split):
    """First operator of the fixed list that applies, as (name, new text)."""
    toks = tokens(text)
    masked = depth_masks(toks)
    live = [i for i in range(split, len(toks)) if not masked[i]]

    def swap(a, b, binary=True):
        for i in live:
            if toks[i] in (a, b) and (not binary or binary_at(toks, i)):
                new = toks[:]
                new[i] = b if toks[i] == a else a
                return "".join(new)
        return None

    for name in OPERATORS:
        new = None
        if name == "eq_ne":
            new = swap("==", "!=")
        elif name == "lt_le":
            new = swap("<", "<=") if split else None
            if new is None and not split:
                new = swap("<", "<=")
        elif name == "gt_ge":
            new = swap(">", ">=")
        elif name == "and_or":
            new = swap("&&", "||")
        elif name == "add_sub":
            new = swap("+", "-")
        elif name == "invert":
            for i in live:
                if toks[i] == "!":
                    new = "".join(toks[:i] + toks[i + 1:])
                    break
            if new is None:
                words = [t for t in toks if not t.isspace()]
                if "if" in words and "(" in toks:
                    start = toks.index("if")
                    open_at = toks.index("(", start)
                    close_at = operand_end(toks, open_at + 1, ())
                    new = "".join(toks[:open_at + 1] + ["!("] +
                                  toks[open_at + 1:close_at] + [")"] +
                                  toks[close_at:])
        elif name == "const":
            for i in live:
                value = literal_value(toks[i])
                if value and value[0] > 1:
                    width, signed, base, number = value
                    number = number - 1 if number > 0 else number + 1
                    new = "".join(toks[:i] +
                                  [format_literal(width, signed, base, number)] +
                                  toks[i + 1:])
                    break
                if re.fullmatch(r"\d+", toks[i]) and not (
                        i + 1 < len(toks) and toks[i + 1].startswith("'")):
                    number = int(toks[i])
                    number = number - 1 if number > 0 else number + 1
                    new = "".join(toks[:i] + [str(number)] + toks[i + 1:])
                    break
        elif name == "bit_flip":
            flips = {"1'b1": "1'b0", "1'b0": "1'b1", "'0": "'1", "'1": "'0"}
            for i in live:
                if toks[i] in flips:
                    new = "".join(toks[:i] + [flips[toks[i]]] + toks[i + 1:])
                    break
        elif name == "drop_term":
            for i in live:
                if toks[i] == "|" and binary_at(toks, i):
                    end = operand_end(toks, i + 1,
                                      ("|", "||", "&&", "?", ":"))
                    start = i
                    while start > 0 and toks[start - 1].isspace():
                        start -= 1
                    new = "".join(toks[:start] + toks[end:])
                    break
        elif name == "swap_arms":
            for i in live:
                if toks[i] == "?":
                    colon = operand_end(toks, i + 1, (":",))
                    if colon >= len(toks) or toks[colon] != ":":
                        break
                    end = operand_end(toks, colon + 1, ("?",))
                    first = "".join(toks[i + 1:colon]).strip()
                    second = "".join(toks[colon + 1:end]).strip()
                    new = "".join(toks[:i + 1]) + " " + second + " : " + \
                        first + "".join(toks[end:])
                    break
        elif name == "bitand_bitor":
            new = swap("&", "|", binary=False)
        elif name == "shift_plus":
            for i in live:
                if toks[i] in ("<<", ">>", ">>>", "<<<"):
                    j = i + 1
                    while j < len(toks) and toks[j].isspace():
                        j += 1
                    end = j + 1
                    if toks[j] == "(":
                        end = operand_end(toks, j + 1, ()) + 1
                    else:
                        # a field or an index belongs to the amount
                        while end < len(toks) and toks[end] in (".", "["):
                            if toks[end] == "[":
                                end = operand_end(toks, end + 1, ()) + 1
                            else:
                                end += 2
                    amount = "".join(toks[j:end])
                    new = "".join(toks[:j]) + f"({amount} + 1)" + \
                        "".join(toks[end:])
                    break
        if new is not None and new != text:
            return name, new
    return None


def changed_lines(unit, since):
    """Numbers of the lines of unit that were added or changed since a commit."""
    diff = subprocess.run(["git", "diff", "-U0", since, "--", unit],
                          cwd=ROOT, capture_output=True, text=True,
                          check=True).stdout
    numbers = set()
    for match in re.finditer(r"^@@ -\S+ \+(\d+)(?:,(\d+))? @@", diff, re.M):
        start = int(match.group(1))
        count = 1 if match.group(2) is None else int(match.group(2))
        numbers.update(range(start, start + count))
    return numbers


def candidates(unit, block_build=None, revised=False,
               check_labels=("// Checks",), packages=False):
    """Eligible lines of a unit. The revised rules, which later draws may
    choose, also leave out the port reset's assignments and the logic under
    a "Checks" label (or the other labels given), which only feeds
    assertions, and keep the condition of an "end else if" that closes a
    reset branch. With packages, the functions of a package are read like
    those of a module body. The first rules stay as they were, so that the
    earlier draws can be repeated."""
    block_build = BLOCK_BUILD if block_build is None else block_build
    reset = "i_rst_n|i_port_rst_n" if revised else "i_rst_n"
    path = ROOT / unit
    lines = path.read_text().splitlines()
    clean = strip_comments(lines)
    rows = []
    in_body = False
    in_decl = False
    in_header = False
    blocks = []
    in_checks = False
    for number, (raw, (text, skipped)) in enumerate(zip(lines, clean), 1):
        if revised and raw.strip() in check_labels:
            in_checks = True
        words = [t for t in tokens(text) if not t.isspace()]
        if skipped or not words:
            continue
        if words[0] == "endmodule":
            in_checks = False
        if in_checks:
            continue
        in_reset = "reset" in blocks
        if revised and words[0] == "end":
            in_reset = "reset" in blocks[:-1]
        build = next((block_build[b] for b in blocks if b in block_build),
                     "default")
        for i, word in enumerate(words):
            if word == "end" and blocks:
                blocks.pop()
            elif word == "begin":
                label = ""
                if i + 2 < len(words) and words[i + 1] == ":":
                    label = words[i + 2]
                elif re.search(rf"\bif\s*\(\s*!\s*(?:{reset})\s*\)", text):
                    label = "reset"
                blocks.append(label)
        if words[0] == "module":
            in_header = True
            continue
        if packages and words[0] == "package":
            in_body = True
            continue
        if words[0] == "endpackage":
            in_body = False
        if in_header:
            if text.strip() == ");":
                in_header = False
                in_body = True
            continue
        if words[0] == "endmodule":
            in_body = False
        if not in_body:
            continue
        # A wrong reset value is mostly overwritten before use, so the
        # assignments of a reset branch are left out of the pool.
        if in_reset:
            continue
        if in_decl:
            in_decl = not text.rstrip().endswith(";")
            continue
        if is_declaration(words):
            in_decl = not text.rstrip().endswith(";")
            continue
        if words[0] in ("for", "always_ff", "always_comb") or words[0] in (
                ".", ")", "(") or "genvar" in words or words[-1] == "(":
            continue
        if ":" in words and any(w.startswith("g_") for w in words):
            continue
        toks = tokens(text)
        split = statement_split(toks)
        if split is None:
            continue
        lhs = "".join(toks[:split]) if split else ""
        if re.search(r"\bunused", lhs):
            continue
        picked = mutate(text, split)
        if picked is None:
            continue
        operator, new = picked
        rhs = [t for t in toks[split:] if not t.isspace()]
        control = (split == 0 or any(
            t in ("==", "!=", "<", ">", ">=", "&&", "||", "!") or
            (t == "<=" and split) for t in rhs) or
                   bool(CONTROL_NAME.search(lhs)))
        rows.append({
            "unit": unit,
            "line": number,
            "class": "control" if control else "data",
            "operator": operator,
            "old": raw.strip(),
            "new": new.strip() if raw.strip() == text.strip() else None,
            "build": build,
            "text": text,
        })
    for row in rows:
        if row["new"] is None:
            # a trailing comment stays on the mutated line
            comment = row["old"][len(row["text"].strip()):]
            row["new"] = mutate(row["text"], statement_split(
                tokens(row["text"])))[1].strip() + comment
        del row["text"]
    return rows


def shuf(keys, count, seed=SEED_WORD):
    command = (f"shuf -n {count} --random-source=<(yes {seed})")
    result = subprocess.run(["bash", "-c", command],
                            input="\n".join(keys) + "\n",
                            capture_output=True,
                            text=True,
                            check=True)
    return result.stdout.split()


def draw_pool(draw, unit):
    """Eligible lines of a unit under the rules of a later draw."""
    pool = candidates(unit,
                      dict(BLOCK_BUILD, **draw.get("blocks", {}).get(unit, {})),
                      draw.get("revised", False),
                      draw.get("check_labels", ("// Checks",)),
                      draw.get("packages", False))
    if "since" in draw:
        # An elaboration check is not logic, and with the assertion labels
        # neither is the text of its message on a line of its own
        texts = ("$", '"') if "check_labels" in draw else ("$",)
        changed = changed_lines(unit, draw["since"])
        pool = [r for r in pool
                if r["line"] in changed and not r["old"].startswith(texts)]
    if "moved" in draw:
        held = set()
        for line in TABLE.read_text().splitlines():
            fields = line.split("\t")
            if fields[0] in draw["moved"]:
                held.add((fields[1], fields[5]))
        if len(held) != len(draw["moved"]):
            sys.exit(f"rows {', '.join(draw['moved'])} are not all in the table")
        pool = [r for r in pool if (r["unit"], r["old"]) not in held]
    return pool


def list_draw(name):
    """Prints the eligible lines of a later draw, unit by unit."""
    draw = LATER_DRAWS[name]
    for unit in draw["counts"]:
        pool = draw_pool(draw, unit)
        counts = [sum(r["class"] == c for r in pool)
                  for c in ("control", "data")]
        print(f"{unit}: {counts[0]} control, {counts[1]} data")
        for row in pool:
            print(f"  {row['class']:7} {row['line']:4} {row['build']} "
                  f"{row['operator']:12} {row['old']}  ->  {row['new']}")
    return 0


def add_rows(name, write):
    """Appends the rows of a later draw, leaving every existing row alone."""
    draw = LATER_DRAWS[name]
    table = TABLE.read_text()
    marker = f"# draw {name}, seed word {draw['seed']}\n"
    if marker in table:
        sys.exit(f"draw {name} is already in {TABLE.name}")
    numbers = [int(line.split("\t")[0][1:]) for line in table.splitlines()
               if line.startswith("m")]
    if max(numbers, default=0) >= draw["first"]:
        sys.exit(f"ids from m{draw['first']} on are taken")
    number = draw["first"] - 1

    out = [marker]
    for unit, per_class in draw["counts"].items():
        pool = draw_pool(draw, unit)
        by_key = {f"{r['unit']}:{r['line']}": r for r in pool}
        for cls, count in zip(("control", "data"), per_class):
            keys = [k for k, r in by_key.items() if r["class"] == cls]
            if len(keys) < count:
                sys.exit(f"{unit} has {len(keys)} {cls} lines, {count} wanted")
            for key in shuf(keys, count, draw["seed"]):
                row = by_key[key]
                number += 1
                fields = [
                    f"m{number:02d}", row["unit"], str(row["line"]),
                    row["class"], row["operator"], row["old"], row["new"],
                    draw.get("tests", {}).get(row["unit"]) or UNITS[row["unit"]],
                    row["build"]
                ]
                out.append("\t".join(fields) + "\n")
    if write:
        if not table.endswith("\n"):
            table += "\n"
        TABLE.write_text(table + "".join(out))
        print(f"appended {len(out) - 1} rows")
    else:
        sys.stdout.write("".join(out))
    return 0


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--list", action="store_true",
                        help="print the eligible lines and stop")
    parser.add_argument("--write", action="store_true",
                        help="write the table, which must not exist yet")
    parser.add_argument("--add", choices=sorted(LATER_DRAWS),
                        help="append the rows of a later draw")
    opts = parser.parse_args()
    if opts.add and opts.list:
        return list_draw(opts.add)
    if opts.add:
        return add_rows(opts.add, opts.write)

    pool = []
    for unit in UNITS:
        if (ROOT / unit).exists():
            pool += candidates(unit)
        else:
            print(f"{unit} is missing and is left out of the draw",
                  file=sys.stderr)
    if opts.list:
        for row in pool:
            print(f"{row['class']:7} {row['unit']}:{row['line']} {row['build']} "
                  f"{row['operator']:12} {row['old']}  ->  {row['new']}")
        counts = {c: sum(r["class"] == c for r in pool)
                  for c in ("control", "data")}
        print(f"{len(pool)} eligible lines, {counts}")
        return 0

    by_key = {f"{r['unit']}:{r['line']}": r for r in pool}
    drawn = []
    for cls in ("control", "data"):
        keys = [k for k, r in by_key.items() if r["class"] == cls]
        drawn += [by_key[k] for k in shuf(keys, PER_CLASS)]

    out = [HEADER]
    for number, row in enumerate(drawn, 1):
        fields = [
            f"m{number:02d}", row["unit"], str(row["line"]), row["class"],
            row["operator"], row["old"], row["new"], UNITS[row["unit"]],
            row["build"]
        ]
        out.append("\t".join(fields) + "\n")
    if opts.write:
        if TABLE.exists():
            sys.exit(f"{TABLE.name} exists, and a later draw only adds rows")
        TABLE.write_text("".join(out))
        print(f"wrote {len(drawn)} rows")
    else:
        sys.stdout.write("".join(out))
    return 0


if __name__ == "__main__":
    sys.exit(main())
