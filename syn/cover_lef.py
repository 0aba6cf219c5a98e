#!/usr/bin/env python3
"""Copy a macro's LEF with its obstruction on one layer widened to the whole macro."""

import argparse
import re
import sys
from pathlib import Path


def cover(text, layer):
    size = re.search(r"^\s*SIZE\s+(\S+)\s+BY\s+(\S+)\s*;", text, re.MULTILINE)
    obs = re.search(r"^\s*OBS\b.*?^\s*END\b", text, re.MULTILINE | re.DOTALL)
    if not size or not obs:
        raise ValueError("no SIZE or OBS section")

    # Every RECT of the layer, up to the next LAYER or the end of OBS, gives
    # way to one that spans the macro
    pattern = re.compile(rf"^([ \t]*)LAYER\s+{layer}\s*;\n(?:\s*RECT\b[^;]*;\n)+", re.MULTILINE)
    found = pattern.search(text, obs.start(), obs.end())
    if not found:
        raise ValueError(f"the OBS section has no rectangles on {layer}")
    indent = found.group(1)
    rect = f"{indent}LAYER {layer} ;\n{indent}RECT 0 0 {size.group(1)} {size.group(2)} ;\n"
    return text[:found.start()] + rect + text[found.end():]


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("source")
    parser.add_argument("target")
    parser.add_argument("--layer", required=True)
    opts = parser.parse_args()

    try:
        text = cover(Path(opts.source).read_text(), opts.layer)
    except (OSError, ValueError) as error:
        print(f"cover_lef: {opts.source}: {error}", file=sys.stderr)
        return 1

    # Several make calls read the config, so the file is only replaced when
    # it changes, and never left half written
    target = Path(opts.target)
    if not target.exists() or target.read_text() != text:
        target.parent.mkdir(parents=True, exist_ok=True)
        partial = target.with_name(target.name + ".part")
        partial.write_text(text)
        partial.replace(target)
    print(target)
    return 0


if __name__ == "__main__":
    sys.exit(main())
