#!/usr/bin/env python3
"""Applies the mutants of mutants.tsv to copies of the tree and runs their tests."""

import argparse
import concurrent.futures
import os
import re
import signal
import shutil
import subprocess
import sys
import threading
import time
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
sys.path.insert(0, str(ROOT / "dv"))
from run_tests import LOG_LIMIT, Cores  # noqa: E402

TABLE = Path(__file__).resolve().parent / "mutants.tsv"
WORK = ROOT / "build" / "mutants"
COPY = ["rtl", "dv", "include", "tools", "Makefile"]
FIELDS = ["id", "unit", "line", "class", "operator", "old", "new", "test",
          "build"]

# Survivors that were settled, by id, with the reason
WAIVED = {
    "m11": "one extra zero pad bin into a window cleared by the restart",
    "m25": "two more sort passes, still inside the zone decision bound",
}
EQUIVALENT = {
    "m31": "both arms give the floor when the boundary sits one step above it",
    "m61": "the calibration table has no padding with eight channels and "
           "four rows a lane",
    "m81": "a position on the spent boundary has no fresh SPAD, and N is at "
           "least 1",
    "m83": "channel 0 never uses its lower neighbour, whose usable bit is a "
           "constant zero",
    "m85": "idle hit words never reach a flag, because every gate opens with "
           "a first beat that masks the history",
    "m108": "in a line the last row's credits are still out, so busy never "
            "rests on the line term alone",
    "m119": "at the upper bound both arms of the limit return the bound",
    "m121": "at the lower bound both arms of the limit return the bound",
}

# Equivalent rows whose proof is quick enough to repeat on every run: the
# strategy, the top it elaborates and any wrapper it reads. Such a row is
# settled only if the proof passes again on the tree being run.
REPROVE = {
    "m61": ("same", "clm_rng"),
    "m81": ("equiv", "clm_coinc_legal", "dv/mutants/proofs/clm_coinc_legal.sv"),
    "m85": ("miter", "clm_spatial_miter",
            "dv/mutants/proofs/clm_spatial_miter.sv"),
    "m108": ("miter", "clm_seq_miter", "dv/mutants/proofs/clm_seq_miter.sv"),
}

# Tests written for survivors, run with the row's own tests
ADDED_TESTS = {"m05": "mutant_seq_final", "m53": "fhist_release_collide"}

# Survivors of their own build that a test kills in another build, run
# there after their own run survives
ADDED_RUNS = {"m48": ("rng_lane_ranging", "ch4")}

# What a testbench prints when its checks fail, the cycle watchdog included
TB_FAIL = re.compile(r"^(ERROR|FATAL|TEST FAILED).*$", re.MULTILINE)

# A testbench that keeps printing after a failed check can fill the disk
# (7.9 GB once), so a run is stopped as soon as one of its logs passes the
# test runner's own limit. It counts as killed only if the part of the log
# written before the stop holds a failed check, and as an error of the runner
# otherwise. The file size limit is a second guard for growth between two
# looks.
FILE_LIMIT = 1 << 30
POLL_S = 0.25
STOPPED = re.compile(r"^STOPPED \S+ passed \d+ bytes after a failed check: (.*)$",
                     re.MULTILINE)
FLOODED = re.compile(r"^STOPPED \S+ passed \d+ bytes with no failed check$",
                     re.MULTILINE)

SUMMARY = re.compile(r"^(\d+) passed, (\d+) failed\s*$", re.MULTILINE)
RESULT = re.compile(r"^(PASS|FAIL|XFAIL|XPASS)\s+(\S+) .*$", re.MULTILINE)


def read_table():
    rows = []
    for number, line in enumerate(TABLE.read_text().splitlines(), 1):
        if not line.strip() or line.startswith("#"):
            continue
        values = line.split("\t")
        if len(values) != len(FIELDS):
            sys.exit(f"{TABLE.name}:{number}: expected {len(FIELDS)} fields")
        rows.append(dict(zip(FIELDS, values)))
    return rows


def make_copy(dest):
    if dest.exists():
        shutil.rmtree(dest)
    dest.mkdir(parents=True)
    for name in COPY:
        src = ROOT / name
        if src.is_dir():
            shutil.copytree(src, dest / name,
                            ignore=shutil.ignore_patterns("__pycache__"))
        elif src.exists():
            shutil.copy2(src, dest / name)


def find_line(row, lines):
    """Line that holds the old text, or None and the reason."""
    number = int(row["line"])
    # The line may have moved since the draw, if its text is still unique
    if not (number <= len(lines) and lines[number - 1].strip() == row["old"]):
        matches = [i + 1 for i, l in enumerate(lines) if l.strip() == row["old"]]
        if len(matches) != 1:
            return None, ("line gone" if not matches else
                          f"old text on {len(matches)} lines")
        number = matches[0]
    return number, None


def apply(row, dest):
    """Puts the fault in the copy. Returns (line used, error or None)."""
    path = dest / row["unit"]
    if not path.exists():
        return None, "unit gone"
    lines = path.read_text().split("\n")
    number, error = find_line(row, lines)
    if error:
        return None, error
    text = lines[number - 1]
    indent = text[:len(text) - len(text.lstrip())]
    if row["new"] == row["old"]:
        return number, "mutant equals the original"
    lines[number - 1] = indent + row["new"]
    path.write_text("\n".join(lines))
    return number, None


def first_fail(path, limit=LOG_LIMIT):
    """First failed check in the first limit bytes of a run log."""
    with open(path, "rb") as log:
        head = log.read(limit)
    for line in head.decode(errors="replace").splitlines():
        if TB_FAIL.match(line):
            return line
    return None


def flooded(dest):
    """A run log of the copy that has grown past LOG_LIMIT."""
    for path in (dest / "build").rglob("run.log"):
        try:
            if path.stat().st_size > LOG_LIMIT:
                return path
        except FileNotFoundError:
            continue
    return None


def limit_files():
    import resource
    resource.setrlimit(resource.RLIMIT_FSIZE, (FILE_LIMIT, FILE_LIMIT))


def run_make(dest, tests, build, timeout):
    command = ["make", "-C", str(dest), "test", f"TESTS={tests}",
               f"BUILDS={build}", "SIMS=sim", "JOBS=1",
               f"TIMEOUT={timeout}"]
    log = dest / "mutant.log"
    with open(log, "w") as out:
        out.write("$ " + " ".join(command) + "\n")
        out.flush()
        process = subprocess.Popen(command, stdout=out,
                                   stderr=subprocess.STDOUT,
                                   stdin=subprocess.DEVNULL,
                                   start_new_session=True,
                                   preexec_fn=limit_files)
        path = None
        while path is None and process.poll() is None:
            time.sleep(POLL_S)
            path = flooded(dest)
        if path is not None:
            os.killpg(process.pid, signal.SIGKILL)
        process.wait()
        # a log can also pass the size in the last second of a run
        path = path or flooded(dest)
        if path is not None:
            line = first_fail(path)
            where = path.relative_to(dest)
            if line:
                out.write(f"STOPPED {where} passed {LOG_LIMIT} bytes after "
                          f"a failed check: {line}\n")
            else:
                out.write(f"STOPPED {where} passed {LOG_LIMIT} bytes with "
                          f"no failed check\n")
    return log.read_text(errors="replace")


def verdict(text, dest):
    """killed, survived, no-build, time-out or error, and the detail."""
    stopped = STOPPED.search(text)
    if stopped:
        return "killed", f"stopped early: {stopped.group(1)}"
    if FLOODED.search(text):
        return "error", "log passed the size limit with no failed check"
    summary = SUMMARY.search(text)
    if not summary:
        return "error", "no test summary in the log"
    results = RESULT.findall(text)
    if not results:
        return "error", "no test result in the log"
    fails = [line for line in text.splitlines()
             if line.startswith(("FAIL", "XPASS"))]
    if "compile" in " ".join(fails):
        return "no-build", fails[0]
    if any("time-out" in line for line in fails):
        return "time-out", next(l for l in fails if "time-out" in l)
    if int(summary.group(2)) > 0:
        # a kill needs a failed check in the log, not a crash of the run
        for line in fails:
            log = re.search(r"; (\S+run\.log)\)$", line)
            if log and (dest / log.group(1)).exists():
                found = first_fail(dest / log.group(1))
                if found:
                    return "killed", f"{line.split()[1]}: {found}"
        return "error", fails[0] if fails else "failed without a check"
    return "survived", f"{summary.group(1)} passed"


def drop_outputs(build):
    """Keeps only the logs of a copy's runs once its verdict is read."""
    if not build.exists():
        return
    for path in sorted(build.rglob("*"), reverse=True):
        if path.is_file() and path.name not in ("run.log", "compile.log"):
            path.unlink(missing_ok=True)
        elif path.is_file() and path.stat().st_size > LOG_LIMIT:
            os.truncate(path, LOG_LIMIT)
        elif path.is_dir() and not any(path.iterdir()):
            path.rmdir()


def run_row(row, timeout, baseline):
    dest = WORK / row.get("dir", row["id"])
    start = time.time()
    make_copy(dest)
    if baseline:
        number, error = int(row["line"]), None
    else:
        number, error = apply(row, dest)
    if error:
        return row, "not applied", error, time.time() - start
    status, detail = verdict(run_make(dest, row["test"], row["build"],
                                      timeout), dest)
    drop_outputs(dest / "build")
    added = ADDED_RUNS.get(row["id"])
    if status == "survived" and added and not baseline and "dir" not in row:
        tests, build = added
        status, more = verdict(run_make(dest, tests, build, timeout), dest)
        drop_outputs(dest / "build")
        detail = f"{detail} in {row['build']}, then {more} in {build}"
    if not baseline and number != int(row["line"]):
        detail += f" (line moved to {number})"
    return row, status, detail, time.time() - start


def strip_assertions(text):
    """Drops the concurrent assertions, which the proof reader refuses."""
    lines = text.split("\n")
    # Assertions under `ifndef SYNTHESIS are dropped by the reader already
    start = None
    depth = 0
    for i, line in enumerate(lines):
        word = line.strip()
        if word.startswith("`ifndef SYNTHESIS") or (
                depth and word.startswith(("`ifdef", "`ifndef"))):
            depth += 1
        elif depth and word.startswith("`endif"):
            depth -= 1
        elif not depth and re.match(r"\s*a_\w+\s*:\s*$", line):
            start = i
            break
    end = max(i for i, l in enumerate(lines) if l.startswith("endmodule"))
    if start is not None:
        lines = lines[:start] + lines[end:]
    return "\n".join(lines)


def kill_tree(pid):
    """Kills a process and every process below it. eqy runs its solvers
    under a make that takes a process group of its own, so killing the
    group of eqy alone would leave them running."""
    children = {}
    for stat in Path("/proc").glob("[0-9]*/stat"):
        try:
            fields = stat.read_text().rsplit(")", 1)[1].split()
        except OSError:
            continue
        children.setdefault(int(fields[1]), []).append(int(stat.parent.name))
    todo = [pid]
    found = []
    while todo:
        current = todo.pop()
        found.append(current)
        todo += children.get(current, [])
    for current in found:
        try:
            os.kill(current, signal.SIGKILL)
        except ProcessLookupError:
            pass


def build_defines(build):
    return re.findall(r"\+define\+(\S+)",
                      (ROOT / f"rtl/build_{build}.f").read_text())


def run_yosys(folder, script, log, deadline):
    """Exit code of Yosys on a script, or None after the deadline."""
    with open(folder / "console.log", "a") as out:
        process = subprocess.Popen(
            ["yosys", "-q", "-l", str(log), str(script)],
            cwd=folder, stdout=out, stderr=subprocess.STDOUT,
            stdin=subprocess.DEVNULL, start_new_session=True)
        try:
            return process.wait(timeout=max(1, deadline - time.time()))
        except subprocess.TimeoutExpired:
            kill_tree(process.pid)
            process.wait()
            return None


def fresh_copy(row, work):
    """An empty work folder holding a copy of the tree with the row's fault
    applied under tree/, and the error if the fault could not be applied."""
    if work.exists():
        shutil.rmtree(work)
    work.mkdir(parents=True)
    make_copy(work / "tree")
    _, error = apply(row, work / "tree")
    return work, error


def prove_same(row, build, top, timeout, confirm=False):
    """Whether the design below top elaborates to the same netlist with the
    mutant as without it, in one build. Identical netlists are equivalent,
    and any difference fails the check, even one that a proof would find
    harmless."""
    work, error = fresh_copy(row, WORK / "same" / f"{row['id']}_{build}")
    if error:
        return "not applied", error

    # Each side reads its unit by the same relative name, from folders of the
    # same depth, because the netlist keeps some file names
    unit = Path(row["unit"]).name
    files = [
        unit if name == row["unit"] else str(ROOT / name)
        for name in (ROOT / "rtl/clm_rtl.f").read_text().split()
    ]
    defines = " ".join("-D " + d for d in build_defines(build))
    script = (
        f"read_slang --ignore-assertions --unroll-limit=100000 -D SYNTHESIS "
        f"{defines} {' '.join(files)} --top {top}\n"
        f"hierarchy -top {top}\n"
        f"select -assert-min 1 a:src={unit}:*\n"
        "proc\nopt_clean\nattrmap -remove src\nwrite_rtlil netlist.il\n")
    (work / "elaborate.ys").write_text(script)

    netlists = []
    deadline = time.time() + timeout
    for side, src in (("gold", ROOT / row["unit"]),
                      ("gate", work / "tree" / row["unit"])):
        folder = work / side
        folder.mkdir()
        shutil.copy2(src, folder / unit)
        log = folder / "yosys.log"
        code = run_yosys(folder, "../elaborate.ys", log.name, deadline)
        if code is None:
            return "undecided", f"time-out after {timeout} s ({log})"
        netlist = folder / "netlist.il"
        if code != 0 or not netlist.exists():
            return "not proved", f"{side} did not elaborate, exit {code} ({log})"
        text = netlist.read_text()
        if not re.search(rf"^module \\{top}$", text, re.MULTILINE):
            return "not proved", f"no module {top} in {netlist}"
        netlists.append(text.split("\n"))

    gold, gate = netlists
    for number, (left, right) in enumerate(zip(gold, gate), 1):
        if left != right:
            return "not proved", f"netlists differ at line {number} ({work})"
    if len(gold) != len(gate):
        return "not proved", f"netlists differ in length ({work})"
    if not confirm:
        return "proved", f"same netlist of {top}, {len(gold)} lines ({work})"

    # Yosys's own equivalence passes on the two netlists, as a second check
    (work / "equiv.ys").write_text(
        f"read_rtlil gold/netlist.il\nrename {top} gold\n"
        f"read_rtlil gate/netlist.il\nrename {top} gate\n"
        "memory_map\nopt_clean\nequiv_make gold gate equiv\n"
        "hierarchy -top equiv\nequiv_struct\nequiv_simple -seq 2\n"
        "equiv_status -assert\n")
    log = work / "equiv.log"
    code = run_yosys(work, "equiv.ys", log.name, deadline)
    if code is None:
        return "undecided", f"same netlist, equivalence passes timed out ({log})"
    found = re.search(r"Of those cells (\d+) are proven and (\d+) are unproven",
                      log.read_text(errors="replace"))
    if code != 0 or not found or found.group(2) != "0":
        return "not proved", f"same netlist, equivalence passes failed ({log})"
    return "proved", (f"same netlist of {top}, {len(gold)} lines, and "
                      f"{found.group(1)} equivalences proved ({work})")


def prove_equiv(row, build, top, wrap, timeout, cut=""):
    """Yosys's equivalence passes on the flattened design below top, original
    against mutant, in one build. A wrapper can hold inputs of the unit in
    the range that the rest of the design keeps them in, and it is read on
    both sides. The modules named in cut are not elaborated, and their
    instances are turned into ports of the top on both sides: their inputs
    become outputs that the proof compares, and their outputs become inputs
    that both sides share. Identical modules with equal inputs from reset on
    give equal outputs, so this only leaves out logic that the mutant
    cannot reach without changing a compared port."""
    work, error = fresh_copy(row, WORK / "equiv" / f"{row['id']}_{build}")
    if error:
        return "not applied", error
    unit = Path(row["unit"]).name
    others = [
        str(ROOT / name) for name in (ROOT / "rtl/clm_rtl.f").read_text().split()
        if name != row["unit"]
    ]
    if wrap:
        others.append(str((ROOT / wrap).resolve()))
    defines = " ".join("-D " + d for d in build_defines(build))
    modules = cut.replace(",", " ").split()
    boxes = " ".join(f"--blackboxed-module {m}" for m in modules)
    cells = " ".join(f"t:{m}" for m in modules)
    evert = (f"select -assert-min 1 {cells}\nexpose -evert {cells}\n"
             f"select -assert-none {cells}\nopt_clean\n") if modules else ""
    for side, src in (("gold", ROOT / row["unit"]),
                      ("gate", work / "tree" / row["unit"])):
        folder = work / side
        folder.mkdir()
        shutil.copy2(src, folder / unit)
        (folder / "elaborate.ys").write_text(
            f"read_slang --ignore-assertions --unroll-limit=100000 -D SYNTHESIS "
            f"{defines} {boxes} {' '.join(others)} {unit} --top {top}\n"
            f"hierarchy -top {top}\n"
            f"select -assert-min 1 a:src={unit}:*\n"
            "proc\nflatten\nopt_clean\nmemory_map\nopt_clean\n"
            f"{evert}rename {top} {side}\nwrite_rtlil ../{side}.il\n")

    deadline = time.time() + timeout
    for side in ("gold", "gate"):
        folder = work / side
        code = run_yosys(folder, "elaborate.ys", "yosys.log", deadline)
        if code is None:
            return "undecided", f"time-out after {timeout} s ({folder})"
        if code != 0 or not (work / f"{side}.il").exists():
            return "not proved", f"{side} did not elaborate, exit {code} ({folder})"

    # Two steps back reach the registers that feed the mutated line
    (work / "equiv.ys").write_text(
        "read_rtlil gold.il\nread_rtlil gate.il\n"
        "equiv_make gold gate equiv\nhierarchy -top equiv\nequiv_struct\n"
        "equiv_simple -seq 2\nequiv_induct -seq 2\nequiv_status -assert\n")
    log = work / "equiv.log"
    code = run_yosys(work, "equiv.ys", log.name, deadline)
    if code is None:
        return "undecided", f"equivalence passes timed out ({log})"
    text = log.read_text(errors="replace")
    found = re.search(r"Of those cells (\d+) are proven and (\d+) are unproven",
                      text)
    if code != 0 or not found or found.group(2) != "0" or \
            "Equivalence successfully proven!" not in text:
        return "not proved", f"equivalence passes failed ({log})"
    return "proved", (f"{found.group(1)} equivalences of {top} proved "
                      f"({work})")


def prove_miter(row, build, top, wrap, timeout, depth):
    """k-induction of a harness that runs the unit and its mutant side by
    side on the same inputs and asserts that their outputs agree. The mutant
    is the unit's module renamed with the suffix _mutant, and the harness
    given by wrap instantiates both. The harness holds the inputs to the
    unit's environment with its own assumptions and can state invariants
    over both copies, so the induction needs only a few steps. It is read
    with the packages and the unit, so the unit must not instantiate other
    modules."""
    work, error = fresh_copy(row, WORK / "miter" / f"{row['id']}_{build}")
    if error:
        return "not applied", error
    if not wrap:
        return "not proved", "--strategy miter needs a harness (--wrap)"
    module = Path(row["unit"]).stem
    text, count = re.subn(rf"^module {module}$", f"module {module}_mutant",
                          (work / "tree" / row["unit"]).read_text(),
                          flags=re.MULTILINE)
    if count != 1:
        return "not proved", f"module {module} found {count} times"
    # The reader refuses concurrent assertions outside `ifndef SYNTHESIS, so
    # both copies are read without them, as in the eqy proofs
    mutant = work / f"{module}_mutant.sv"
    mutant.write_text(strip_assertions(text))
    original = work / Path(row["unit"]).name
    original.write_text(strip_assertions((ROOT / row["unit"]).read_text()))
    packages = [ROOT / name
                for name in (ROOT / "rtl/clm_rtl.f").read_text().split()
                if name.endswith("_pkg.sv")]
    files = packages + [original, mutant, (ROOT / wrap).resolve()]
    defines = " ".join("-D " + d for d in build_defines(build))
    names = " ".join(path.name for path in files)
    # bitwuzla decides the induction of m85 in seconds, where yices gave no
    # answer in 23 minutes
    (work / "miter.sby").write_text(
        f"[options]\nmode prove\ndepth {depth}\n\n"
        "[engines]\nsmtbmc bitwuzla\n\n"
        f"[script]\nread_slang -D SYNTHESIS -D FORMAL {defines} {names} "
        f"--top {top}\nprep -flatten -top {top}\nmemory_map\nopt_clean\n\n"
        "[files]\n" + "".join(f"{path}\n" for path in files))
    log = work / "sby.log"
    with open(log, "w") as out:
        process = subprocess.Popen(["sby", "-f", "miter.sby"], cwd=work,
                                   stdout=out, stderr=subprocess.STDOUT,
                                   stdin=subprocess.DEVNULL,
                                   start_new_session=True)
        try:
            code = process.wait(timeout=timeout)
        except subprocess.TimeoutExpired:
            kill_tree(process.pid)
            process.wait()
            return "undecided", f"time-out after {timeout} s ({log})"
    text = log.read_text(errors="replace")
    if code == 0 and re.search(r"DONE \(PASS, rc=0\)", text) and \
            "successful proof by k-induction" in text:
        return "proved", f"k-induction of {top}, depth {depth} ({log})"
    status = re.search(r"DONE \((\w+), rc=\d+\)", text)
    return "not proved", (f"{status.group(1) if status else 'no status'}, "
                          f"exit {code} ({log})")


def prove(row, build, strategy, nomatch, timeout, params="", jobs=1,
          top="clm_top", confirm=False, wrap="", cut="", depth=2):
    """Equivalence of the unit against its mutant, in one build."""
    if strategy == "same":
        return prove_same(row, build, top, timeout, confirm)
    if strategy == "equiv":
        return prove_equiv(row, build, top, wrap, timeout, cut)
    if strategy == "miter":
        return prove_miter(row, build, top, wrap, timeout, depth)
    work, error = fresh_copy(row, WORK / "eqy" / f"{row['id']}_{build}")
    if error:
        return "not applied", error
    module = Path(row["unit"]).stem
    defines = " ".join("-D " + d for d in build_defines(build))
    for side, src in (("gold", ROOT / row["unit"]),
                      ("gate", work / "tree" / row["unit"])):
        (work / f"{side}.sv").write_text(strip_assertions(src.read_text()))
    # The packages and the modules that the unit instantiates, unchanged
    others = [
        str(ROOT / name) for name in (ROOT / "rtl/clm_rtl.f").read_text().split()
        if name != row["unit"] and not name.startswith("rtl/macros/")
    ]
    overrides = " ".join(f"-G {p}" for p in params.replace(",", " ").split())
    sections = []
    for side in ("gold", "gate"):
        sections.append(
            f"[{side}]\nread_slang --ignore-assertions --unroll-limit=100000 "
            f"-D SYNTHESIS {defines} {overrides} "
            f"{' '.join(others)} {work / (side + '.sv')} --top {module}\n"
            f"prep -top {module}\nmemory_map\nopt_clean\n")
    if nomatch:
        lines = [f"[match {module}]"]
        for name in nomatch.split(","):
            lines += [f"gold-nomatch {name}", f"gate-nomatch {name}"]
        sections.append("\n".join(lines) + "\n")
    if strategy == "sby":
        sections.append("[strategy sby]\nuse sby\ndepth 20\nengine smtbmc yices\n")
    else:
        sections.append("[strategy sat]\nuse sat\ndepth 5\n")
    config = work / f"{row['id']}.eqy"
    config.write_text("\n".join(sections))
    log = work / "eqy.log"
    with open(log, "w") as out:
        process = subprocess.Popen(["eqy", "-j", str(jobs), "-f", config.name,
                                    "-d", "run"],
                                   cwd=work, stdout=out,
                                   stderr=subprocess.STDOUT,
                                   start_new_session=True)
        try:
            code = process.wait(timeout=timeout)
        except subprocess.TimeoutExpired:
            kill_tree(process.pid)
            process.wait()
            return "undecided", f"time-out after {timeout} s ({log})"
    text = log.read_text(errors="replace")
    if code == 0 and "Successfully proved designs equivalent" in text and \
            re.search(r"DONE \(PASS, rc=0\)", text):
        return "proved", str(log)
    return "not proved", f"exit {code} ({log})"


def settlement(name, status):
    """killed, equivalent, waived or open."""
    if status in ("killed", "equivalent"):
        return status
    if status == "survived" and name in WAIVED:
        return "waived"
    # A row that is proved again on each run is settled by that proof alone
    if status == "survived" and name in EQUIVALENT and name not in REPROVE:
        return "equivalent"
    return "open"


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("ids", nargs="*", help="mutant ids, all by default")
    parser.add_argument("--units", default="",
                        help="run only the rows of these units (clm_fe ...)")
    parser.add_argument("--jobs", type=int, default=4)
    parser.add_argument("--timeout", type=int, default=1800)
    parser.add_argument("--tests", default="",
                        help="run these tests instead of each row's own")
    parser.add_argument("--build", default="",
                        help="run in this build instead of each row's own")
    parser.add_argument("--baseline", action="store_true",
                        help="run each row's tests on the unchanged tree")
    parser.add_argument("--prove", action="store_true",
                        help="prove each mutant equivalent to the unit")
    parser.add_argument("--check", action="store_true",
                        help="only report whether each row finds its text")
    parser.add_argument("--strategy", default="sat",
                        choices=["sat", "sby", "same", "equiv", "miter"],
                        help="eqy with SAT or sby, the same netlist, "
                        "Yosys's equivalence passes, or k-induction of a "
                        "harness with the unit and its mutant")
    parser.add_argument("--top", default="clm_top",
                        help="top that --strategy same or equiv elaborates")
    parser.add_argument("--wrap", default="",
                        help="wrapper read with the design for --strategy "
                        "equiv, or the harness of --strategy miter")
    parser.add_argument("--depth", type=int, default=2,
                        help="steps of the induction of --strategy miter")
    parser.add_argument("--cut", default="",
                        help="modules that --strategy equiv turns into ports "
                        "of the top")
    parser.add_argument("--equiv", action="store_true",
                        help="also run the equivalence passes after "
                        "--strategy same")
    parser.add_argument("--nomatch", default="",
                        help="signals the proof must not cut at")
    parser.add_argument("--param", default="",
                        help="parameters of the proved unit (NCH=8 ...)")
    opts = parser.parse_args()
    if opts.jobs > 4:
        sys.exit("at most 4 mutants at once")

    rows = read_table()
    if opts.ids:
        unknown = set(opts.ids) - {r["id"] for r in rows}
        if unknown:
            sys.exit(f"unknown mutant {' '.join(sorted(unknown))}")
        rows = [r for r in rows if r["id"] in opts.ids]
    if opts.units:
        units = {Path(u).stem for u in opts.units.replace(",", " ").split()}
        rows = [r for r in rows if Path(r["unit"]).stem in units]
    for row in rows:
        if row["id"] in ADDED_TESTS:
            row["test"] += "," + ADDED_TESTS[row["id"]]
        if opts.tests:
            row["test"] = opts.tests
        if opts.build:
            row["build"] = opts.build
        if opts.tests or opts.build:
            row["dir"] = row["id"] + "_probe"
    probe = bool(opts.tests or opts.build)
    if opts.baseline:
        # one run per test set and build
        seen = {}
        for row in rows:
            key = (row["test"], row["build"])
            seen.setdefault(key, dict(row, id="base_" + str(len(seen))))
        rows = list(seen.values())
    if not rows:
        print("no mutant selected")
        return 1

    if opts.check:
        missing = 0
        for row in rows:
            path = ROOT / row["unit"]
            if not path.exists():
                number, error = None, "unit gone"
            else:
                number, error = find_line(row, path.read_text().split("\n"))
            if error:
                missing += 1
                print(f"{row['id']:8} {row['unit']}:{row['line']} {error}")
            elif number != int(row["line"]):
                print(f"{row['id']:8} {row['unit']}:{row['line']} "
                      f"moved to {number}")
            else:
                print(f"{row['id']:8} {row['unit']}:{row['line']} found")
        return 1 if missing else 0

    start = time.time()
    WORK.mkdir(parents=True, exist_ok=True)
    if opts.prove:
        status = 0
        for row in rows:
            result, detail = prove(row, row["build"], opts.strategy,
                                   opts.nomatch, opts.timeout, opts.param,
                                   opts.jobs, opts.top, opts.equiv,
                                   opts.wrap, opts.cut, opts.depth)
            print(f"{row['id']:8} {result:11} {row['build']} {detail}")
            status |= result != "proved"
        print(f"run time {time.time() - start:.0f} s")
        return status
    results = []
    cores = Cores(opts.jobs)
    lock = threading.Lock()

    # Repeat the quick proof of an equivalent survivor on this tree
    def reprove(row, status, detail, seconds):
        if opts.baseline or probe or status != "survived" or \
                row["id"] not in REPROVE:
            return row, status, detail, seconds
        strategy, top, *wrap = REPROVE[row["id"]]
        begin = time.time()
        result, more = prove(row, row["build"], strategy, "", opts.timeout,
                             top=top, wrap=wrap[0] if wrap else "")
        status = "equivalent" if result == "proved" else "unproved"
        detail = f"{detail}, then proof {result}: {more}"
        return row, status, detail, seconds + time.time() - begin

    # Each row runs one job at a time, on a core of make's job server when
    # there is one, and its proof follows on the same core
    def run_on_core(row):
        with lock:
            grant = cores.take(1, lambda: time.sleep(0.2))
        try:
            return reprove(*run_row(row, opts.timeout, opts.baseline))
        finally:
            cores.give(grant)

    # Rows of the top-level tests take the longest, so they start first
    rows.sort(key=lambda r: not any(t.startswith("top_")
                                    for t in r["test"].split(",")))
    with concurrent.futures.ThreadPoolExecutor(opts.jobs) as pool:
        futures = [pool.submit(run_on_core, r) for r in rows]
        for future in concurrent.futures.as_completed(futures):
            row, status, detail, seconds = future.result()
            if opts.baseline and status == "survived":
                status = "passed"
            results.append((row, status, detail, seconds))
            print(f"{row['id']:8} {status:11} {row['unit']}:{row['line']} "
                  f"{row['build']} {seconds:.0f} s ({detail})", flush=True)

    results.sort(key=lambda r: r[0]["id"])

    name = "baseline" if opts.baseline else "probe" if probe else "results"
    with open(WORK / f"{name}.tsv", "w") as out:
        for row, status, detail, seconds in results:
            out.write(f"{row['id']}\t{status}\t{seconds:.0f}\t{detail}\n")

    counts = {}
    for _, status, _, _ in results:
        counts[status] = counts.get(status, 0) + 1
    print(f"run time {time.time() - start:.0f} s")
    print(", ".join(f"{n} {s}" for s, n in sorted(counts.items())))

    if opts.baseline:
        return 0 if counts.get("passed", 0) == len(results) else 1
    kinds = {"killed": 0, "equivalent": 0, "waived": 0, "open": 0}
    open_rows = []
    for row, status, _, _ in results:
        kind = settlement(row["id"], status)
        kinds[kind] += 1
        if kind == "open":
            open_rows.append(row["id"])
    print(", ".join(f"{n} {k}" for k, n in kinds.items()))
    if open_rows:
        print(f"not killed and not settled: {' '.join(open_rows)}")
        return 1
    return 0


if __name__ == "__main__":
    sys.exit(main())
