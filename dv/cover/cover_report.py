#!/usr/bin/env python3
"""Lists the user cover points of Verilator coverage files, hit and missed."""

import argparse
import re
import sys
from pathlib import Path

# One point a line, its keys and values separated by \1 and \2
POINT = re.compile(r"^C '((?:[^']|'(?! \d+$))*)' (\d+)$")


def parse(path):
    points = []
    lines = Path(path).read_text(errors="strict").splitlines()
    if not lines or not lines[0].startswith("# SystemC::Coverage-"):
        raise ValueError(f"{path}: no coverage header")
    for number, line in enumerate(lines[1:], 2):
        match = POINT.match(line)
        if not match:
            raise ValueError(f"{path}:{number}: cannot parse: {line[:120]!r}")
        fields = {}
        for item in match.group(1).split("\x01"):
            if not item:
                continue
            key, sep, value = item.partition("\x02")
            if not sep:
                raise ValueError(f"{path}:{number}: field without a value: {item!r}")
            fields[key] = value
        if "t" not in fields:
            raise ValueError(f"{path}:{number}: point without a type")
        points.append((fields, int(match.group(2))))
    return points


def name_of(fields):
    # Cover properties are named by their module and label, bins by their
    # covergroup path, so the instances of a unit add up
    kind = fields["t"]
    page = fields.get("page", "")
    if kind == "user":
        module = page.split("/", 1)[1] if page.startswith("v_user/") else ""
        if not module or "o" not in fields:
            return None
        return f"{module}.{fields['o']}"
    if kind == "covergroup":
        return fields.get("h") or None
    return None


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("files", nargs="*")
    opts = parser.parse_args()
    if not opts.files:
        print("cover points: no coverage file found")
        return 1

    counts = {}
    try:
        for path in opts.files:
            for fields, count in parse(path):
                if fields["t"] not in ("user", "covergroup"):
                    continue
                name = name_of(fields)
                if name is None:
                    raise ValueError(f"{path}: cover point without a name: {fields}")
                counts[name] = counts.get(name, 0) + count
    except (OSError, UnicodeDecodeError, ValueError) as error:
        print(f"cover points: {error}")
        return 1

    if not counts:
        print("cover points: none recorded")
        return 1

    hit = sorted(n for n, c in counts.items() if c > 0)
    missed = sorted(n for n, c in counts.items() if c == 0)
    width = max(len(n) for n in counts)
    for name in sorted(counts):
        status = "hit   " if counts[name] else "MISSED"
        print(f"{status} {name:{width}} {counts[name]}")
    print(f"cover points hit {len(hit)} of {len(counts)}, missed {len(missed)}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
