#!/usr/bin/env python3
"""Proves a module that was split into submodules equivalent to the single
module it replaces, both flattened, with Yosys's equivalence passes.

The single module is read in place of the split files, and every other file
of rtl/clm_rtl.f is read unchanged on both sides. After flattening, a name
inside an instance of the split loses its instance prefix where that gives
a name of the single module that the split does not have, so the registers
of both sides pair up and the induction only has to show that their next
states agree. Modules named by --blackbox are not elaborated, and their
instances become ports on both sides (inputs compared, outputs shared),
after the same renaming.
"""

import argparse
import re
import subprocess
import sys
import time
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
NAME = re.compile(r"^\s*(?:wire|cell) .*?(\\\S+)$", re.M)


def yosys(work, step, script):
    """Runs one Yosys script in work, giving its exit code and wall time."""
    (work / f"{step}.ys").write_text(script)
    start = time.time()
    code = subprocess.call(["yosys", "-q", "-l", f"{step}.log", f"{step}.ys"],
                           cwd=work, stdout=subprocess.DEVNULL,
                           stderr=subprocess.STDOUT, stdin=subprocess.DEVNULL)
    return code, time.time() - start


def main():
    parser = argparse.ArgumentParser(description=__doc__.split("\n\n")[0])
    parser.add_argument("--top", required=True, help="the split module")
    parser.add_argument("--single", required=True,
                        help="source of the single module, outside rtl/")
    parser.add_argument("--split", required=True,
                        help="files of the split, comma-separated, in list order; "
                        "each is read instead of the listed file of its name")
    parser.add_argument("--build", default="default")
    parser.add_argument("--blackbox", default="",
                        help="modules turned into ports, comma-separated")
    parser.add_argument("--work", required=True, help="folder for the run")
    args = parser.parse_args()

    work = Path(args.work).resolve()
    work.mkdir(parents=True, exist_ok=True)
    build = (ROOT / f"rtl/build_{args.build}.f").read_text()
    defines = " ".join("-D " + d for d in re.findall(r"\+define\+(\S+)", build))
    split = [str((ROOT / name).resolve()) for name in args.split.split(",")]
    listed = [str(ROOT / name) for name in (ROOT / "rtl/clm_rtl.f").read_text().split()]
    common = [name for name in listed if Path(name).name not in {Path(s).name for s in split}]
    boxes = args.blackbox.replace(",", " ").split()
    cells = " ".join(f"t:{box}" for box in boxes)
    expose = (f"select -assert-min 1 {cells}\nexpose -evert {cells}\n"
              f"select -assert-none {cells}\nopt_clean\n") if boxes else ""
    read = ("read_slang --ignore-assertions --unroll-limit=100000 -D SYNTHESIS "
            f"{defines} " + " ".join(f"--blackboxed-module {box}" for box in boxes))
    flatten = (f" --top {args.top}\nhierarchy -top {args.top}\nproc\nflatten\n"
               "opt_clean\nmemory_map\nopt_clean\n")
    spent = 0.0

    steps = [
        ("gold", read + " " + " ".join(common + [str(Path(args.single).resolve())])
         + flatten + expose + f"rename {args.top} gold\nwrite_rtlil gold.il\n"),
        ("flat", read + " " + " ".join(common + split) + flatten
         + "write_rtlil flat.il\n"),
    ]
    for step, script in steps:
        code, seconds = yosys(work, step, script)
        spent += seconds
        if code:
            sys.exit(f"{args.build}: {step} did not elaborate, see {work}/{step}.log")

    # An exposed cell leaves only its port wires, so its own name is added
    gold = set(NAME.findall((work / "gold.il").read_text()))
    gold |= {name.rsplit(".", 1)[0] for name in gold}
    gate = set(NAME.findall((work / "flat.il").read_text()))
    prefixes = {name.split(".")[0] for name in gate if "." in name}
    targets = {}
    for name in gate:
        prefix = name.split(".")[0]
        short = "\\" + name[len(prefix) + 1:]
        if prefix in prefixes and "." in name and short in gold and short not in gate:
            targets.setdefault(short, []).append(name)
    renames = sorted((names[0], short) for short, names in targets.items()
                     if len(names) == 1)
    script = ("read_rtlil flat.il\n" + f"cd {args.top}\n"
              + "".join(f"rename {old[1:]} {new[1:]}\n" for old, new in renames)
              + "cd ..\n" + expose + f"rename {args.top} gate\nwrite_rtlil gate.il\n")
    code, seconds = yosys(work, "gate", script)
    spent += seconds
    if code:
        sys.exit(f"{args.build}: renaming failed, see {work}/gate.log")

    code, seconds = yosys(work, "equiv", "read_rtlil gold.il\nread_rtlil gate.il\n"
                          "equiv_make gold gate equiv\nhierarchy -top equiv\n"
                          "equiv_struct\nequiv_simple -seq 2\nequiv_induct -seq 2\n"
                          "equiv_status -assert\n")
    spent += seconds
    text = (work / "equiv.log").read_text(errors="replace")
    found = re.search(r"Of those cells (\d+) are proven and (\d+) are unproven", text)
    if code or not found or found.group(2) != "0" or \
            "Equivalence successfully proven!" not in text:
        sys.exit(f"{args.build}: not proved, see {work}/equiv.log")
    print(f"{args.build}: {found.group(1)} equivalences proved, "
          f"{len(renames)} names paired, {spent:.0f} s")


if __name__ == "__main__":
    main()
