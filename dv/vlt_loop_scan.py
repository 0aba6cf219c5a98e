#!/usr/bin/env python3
"""Finds loops in Verilator's C++ that set a pending nonblocking write without waiting."""

import re
import sys
from pathlib import Path

# Verilator 5.052 gives each nonblocking write of a timed process one
# pending slot (__VdlySet__NAME__vN). A loop that sets one in every pass,
# with no co_await between, keeps only the last pass's write, which loses
# the others where they write different parts of a packed variable.
SET = re.compile(r"__VdlySet__(\w+?)__v\d+ = 1U")
STRING = re.compile(r'"([^"\\]|\\.)*"')
WHILE = re.compile(r"\bwhile\s*\(")


def scan(path):
    found = []
    stack = []
    for number, line in enumerate(path.read_text().splitlines(), 1):
        code = STRING.sub('""', line)
        if "co_await" in code:
            for block in stack:
                block["waits"] = True
        match = SET.search(code)
        if match:
            for block in stack:
                if block["loop"]:
                    block["names"].add(match.group(1))
        for char in code:
            if char == "{":
                stack.append({"loop": bool(WHILE.search(code)), "line": number,
                              "waits": False, "names": set()})
            elif char == "}" and stack:
                block = stack.pop()
                if block["loop"] and block["names"] and not block["waits"]:
                    found.append((block["line"], sorted(block["names"])))
    return found


def main():
    if len(sys.argv) < 2:
        sys.exit("usage: vlt_loop_scan.py OBJ_DIR...")
    status = 0
    for folder in sys.argv[1:]:
        sources = sorted(Path(folder).glob("*.cpp"))
        if not sources:
            print(f"{folder}: no generated C++")
            status = 1
            continue
        count = 0
        for source in sources:
            for line, names in scan(source):
                print(f"{source}:{line}: loop writes {' '.join(names)}")
                count += 1
        print(f"{folder}: {count} loops with lost writes")
        status = status or (count > 0)
    return status


if __name__ == "__main__":
    sys.exit(main())
