#!/usr/bin/env python3
"""Runs the proofs' checks on the unchanged RTL and on copies with the faults of faults.tsv."""

import argparse
import concurrent.futures
import os
import re
import signal
import shutil
import subprocess
import sys
import time
from pathlib import Path

ROOT = Path(__file__).resolve().parents[3]
FORMAL = ROOT / "dv" / "formal"
HERE = Path(__file__).resolve().parent
TABLE = HERE / "faults.tsv"
ONE_SHOT = HERE / "clm_one_shot.sv"
STEP_WINDOW = FORMAL / "common" / "clm_step_window.sv"
FIELDS = ["id", "job", "run", "expect", "file", "old", "new", "fault"]
RUN_FORM = re.compile(r"prove|step (?P<steps>\d+)"
                      r"|(?P<engine>bmc|abc) (?P<depth>\d+)(?P<one_shot> one-shot)?")


def read_table():
    rows = []
    for number, line in enumerate(TABLE.read_text().splitlines(), 1):
        if not line.strip() or line.startswith("#"):
            continue
        values = line.split("\t")
        if len(values) != len(FIELDS):
            sys.exit(f"{TABLE.name}:{number}: expected {len(FIELDS)} fields")
        row = dict(zip(FIELDS, values))
        if not RUN_FORM.fullmatch(row["run"]):
            sys.exit(f"{TABLE.name}:{number}: unknown run '{row['run']}'")
        if row["expect"] not in ("found", "escapes"):
            sys.exit(f"{TABLE.name}:{number}: expect must be found or escapes")
        rows.append(row)
    return rows


def step_text(sby, text, steps):
    """The proof's induction step as a bounded check from any start state."""
    sources = [sby.parent / line for line in
               re.search(r"\[files\]\n(.*)", text, flags=re.S).group(1).split()]
    if not any("STEP_CHECK" in path.read_text() for path in sources):
        raise ValueError(f"{sby.name} has no step check")
    text = re.sub(r"\[options\]\n.*?(?=\n\[)",
                  f"[options]\nmode bmc\ndepth {steps + 1}\n", text,
                  count=1, flags=re.S)
    text = re.sub(r"^read_slang ", f"read_slang -D STEP_CHECK={steps} ", text,
                  flags=re.M)
    # The window module goes with the harness, which the last read names
    last = list(re.finditer(r"^read_slang .*? --top", text, flags=re.M))[-1]
    text = (text[:last.end() - len(" --top")] + f" {STEP_WINDOW.name}"
            + text[last.end() - len(" --top"):])
    return text.replace("[files]\n", f"[files]\n../common/{STEP_WINDOW.name}\n")


def job_text(sby, run):
    """The proof job itself, its induction step, or a bounded check of its
    own assertions and assumptions."""
    text = sby.read_text()
    match = RUN_FORM.fullmatch(run)
    if run == "prove":
        return text
    if match.group("steps"):
        return step_text(sby, text, int(match.group("steps")))
    text = re.sub(r"\[options\]\n.*?(?=\n\[)",
                  f"[options]\nmode bmc\ndepth {match.group('depth')}\n", text,
                  count=1, flags=re.S)
    if match.group("engine") == "abc":
        # Yosys's sim writes the trace of a deep failure far sooner than a
        # replay through the SMT solver
        text = re.sub(r"\[engines\]\n.*?(?=\n\[)", "[engines]\nabc bmc3\n",
                      text, count=1, flags=re.S)
        text = text.replace("[options]\n", "[options]\nvcd_sim on\n", 1)
    if match.group("one_shot"):
        # The harness is read last, so its read and prep lines name it as top
        top = re.search(r"^prep .*-top (\S+)", text, flags=re.M).group(1)
        text = text.replace(f"--top {top}\n",
                            f"{ONE_SHOT.name} --top clm_one_shot -D HARNESS={top}\n")
        text = re.sub(r"^(prep .*-top )\S+", r"\1clm_one_shot", text, flags=re.M)
        text = text.replace("[files]\n", f"[files]\n{ONE_SHOT.name}\n")
    return text


def plant(dest, row):
    """Copies the RTL and the proof folders, then plants the row's fault."""
    if dest.exists():
        shutil.rmtree(dest)
    shutil.copytree(ROOT / "rtl", dest / "rtl")
    # Some proofs read their reference models from dv/sva
    shutil.copytree(ROOT / "dv" / "sva", dest / "dv" / "sva")
    for folder in (Path(row["job"]).parent, Path("common")):
        shutil.copytree(FORMAL / folder, dest / "dv" / "formal" / folder)
    shutil.copy(ONE_SHOT, dest / "dv" / "formal" / Path(row["job"]).parent)
    if row["old"] is None:
        return None
    path = dest / row["file"]
    lines = path.read_text().splitlines(keepends=True)
    hits = [i for i, line in enumerate(lines) if line.strip() == row["old"]]
    if len(hits) != 1:
        return f"old text found {len(hits)} times in {row['file']}"
    line = lines[hits[0]]
    indent = line[:len(line) - len(line.lstrip())]
    lines[hits[0]] = indent + row["new"] + "\n"
    path.write_text("".join(lines))
    return None


def stop(process):
    # The proof tool stops its solvers on SIGTERM, which run in process
    # groups of their own, so SIGKILL comes only if it does not exit.
    os.killpg(process.pid, signal.SIGTERM)
    try:
        process.wait(timeout=30)
    except subprocess.TimeoutExpired:
        os.killpg(process.pid, signal.SIGKILL)
        process.wait()


def run_row(row, timeout, work_root):
    dest = work_root / row["id"]
    error = plant(dest, row)
    if error:
        return row, "ERROR", error, 0.0
    sby = dest / "dv" / "formal" / row["job"]
    job = sby.with_name(f"{sby.stem}_check.sby")
    try:
        job.write_text(job_text(sby, row["run"]))
    except ValueError as problem:
        return row, "ERROR", str(problem), 0.0
    work = dest / "run"
    log = dest / "sby.log"
    start = time.time()
    with open(log, "w") as out:
        process = subprocess.Popen(["sby", "-f", "-d", str(work), job.name],
                                   cwd=job.parent, stdout=out,
                                   stderr=subprocess.STDOUT,
                                   start_new_session=True)
        try:
            process.wait(timeout=timeout)
        except subprocess.TimeoutExpired:
            stop(process)
            return row, "TIMEOUT", f"after {timeout} s", time.time() - start
    elapsed = time.time() - start
    status_file = work / "status"
    status = status_file.read_text().split()[0] if status_file.exists() else "ERROR"
    traces = sorted(work.glob("engine_*/trace*.vcd"))
    base = [t for t in traces if "induct" not in t.name]
    if base and row["run"].startswith("step"):
        note = f"step check, {base[0].relative_to(work_root)}"
    elif base:
        note = str(base[0].relative_to(work_root))
    elif traces:
        note = f"induction step only, {traces[0].relative_to(work_root)}"
    else:
        note = "no trace"
    text = log.read_text()
    steps = (re.findall(r"was asserted in frame (\d+)", text)
             or re.findall(r"Checking assertions in step (\d+)", text))
    if status == "FAIL" and base and steps:
        note = f"step {steps[-1]}, {note}"
    # Keep the log, status and trace, and drop the rest of the work folder
    shutil.rmtree(dest / "rtl", ignore_errors=True)
    shutil.rmtree(dest / "dv" / "sva", ignore_errors=True)
    for model in work.glob("model"):
        shutil.rmtree(model, ignore_errors=True)
    return row, status, note, elapsed


def verdict(row, result, note):
    """Returns the outcome's name and whether it is the expected one.

    A fault is found only where its check ends in FAIL with a trace. A step
    check's trace starts from a state that meets the proof's checks, not from
    reset, so it is counted apart. The proof itself may end UNKNOWN when only
    its induction step fails, which finds nothing. Any other check is
    undecided unless it ends in PASS or FAIL.
    """
    if row["old"] is None:
        return ("baseline passed", True) if result == "PASS" else ("baseline FAILED", False)
    if result in ("TIMEOUT", "ERROR") or (result == "UNKNOWN" and row["run"] != "prove"):
        return "undecided", False
    if result not in ("PASS", "FAIL", "UNKNOWN"):
        return "undecided", False
    found = result == "FAIL" and note != "no trace" and "induction step only" not in note
    kind = "found in the step" if row["run"].startswith("step") else "found from reset"
    if row["expect"] == "found":
        return (kind, True) if found else ("NOT FOUND", False)
    return (f"{kind.upper()}, listed as an escape", False) if found else ("escapes as listed", True)


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--jobs", type=int, default=2)
    parser.add_argument("--timeout", type=int, default=600)
    parser.add_argument("--ids", default="", help="fault ids, all if empty")
    parser.add_argument("--work", default="build/formal_faults",
                        help="folder for the copies, under the tree")
    opts = parser.parse_args()

    rows = read_table()
    if opts.ids:
        wanted = opts.ids.replace(",", " ").split()
        rows = sorted((r for r in rows if r["id"] in wanted),
                      key=lambda r: wanted.index(r["id"]))

    # Every check that a fault runs is run once on the unchanged RTL first,
    # where it must pass
    baselines = {}
    for row in rows:
        key = (row["job"], row["run"])
        if key not in baselines:
            name = f"base_{Path(row['job']).stem}_{row['run'].replace(' ', '_')}"
            baselines[key] = dict(row, id=name, old=None, fault="unchanged RTL")
    items = list(baselines.values()) + rows

    work_root = ROOT / opts.work
    work_root.mkdir(parents=True, exist_ok=True)
    counts = {}
    status = 0
    with concurrent.futures.ThreadPoolExecutor(opts.jobs) as pool:
        futures = [pool.submit(run_row, item, opts.timeout, work_root) for item in items]
        for future in futures:
            row, result, note, elapsed = future.result()
            outcome, good = verdict(row, result, note)
            counts[outcome] = counts.get(outcome, 0) + 1
            if not good:
                status = 1
            print(f"{row['id']:6} {Path(row['job']).stem:26} {row['run']:16} "
                  f"{result:8} {elapsed:5.0f} s  {outcome:18} {row['fault']} ({note})",
                  flush=True)
    print(", ".join(f"{n} {name}" for name, n in sorted(counts.items())))
    print("every run ended as expected" if status == 0 else
          "some run did not end as expected")
    return status


if __name__ == "__main__":
    sys.exit(main())
