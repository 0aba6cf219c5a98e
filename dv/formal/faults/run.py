#!/usr/bin/env python3
"""Runs the proofs on copies of the RTL with the faults of faults.tsv."""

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
TABLE = Path(__file__).resolve().parent / "faults.tsv"
FIELDS = ["id", "job", "run", "file", "old", "new", "fault"]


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


def job_text(sby, run):
    """A bounded check of the proof's own assertions and assumptions."""
    text = sby.read_text()
    match = re.fullmatch(r"(bmc|abc) (\d+)", run)
    if not match:
        sys.exit(f"unknown run '{run}'")
    text = re.sub(r"\[options\]\n.*?(?=\n\[)",
                  f"[options]\nmode bmc\ndepth {match.group(2)}\n", text,
                  count=1, flags=re.S)
    if match.group(1) == "abc":
        text = re.sub(r"\[engines\]\n.*?(?=\n\[)", "[engines]\nabc bmc3\n",
                      text, count=1, flags=re.S)
    return text


def make_copy(dest, row):
    """Copies the RTL and the proof folders, then plants the row's fault."""
    if dest.exists():
        shutil.rmtree(dest)
    shutil.copytree(ROOT / "rtl", dest / "rtl")
    for folder in (Path(row["job"]).parent, Path("common")):
        shutil.copytree(FORMAL / folder, dest / "dv" / "formal" / folder)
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


def run_row(row, timeout, work_root):
    dest = work_root / row["id"]
    error = make_copy(dest, row)
    if error:
        return row, "ERROR", error, 0.0
    sby = dest / "dv" / "formal" / row["job"]
    job = sby.with_name(f"{sby.stem}_fault.sby")
    job.write_text(job_text(sby, row["run"]))
    work = dest / "run"
    log = dest / "sby.log"
    start = time.time()
    with open(log, "w") as out:
        # The solvers run in the job's own process group, so a time-out
        # stops them as well
        process = subprocess.Popen(["sby", "-f", "-d", str(work), job.name],
                                   cwd=job.parent, stdout=out,
                                   stderr=subprocess.STDOUT,
                                   start_new_session=True)
        try:
            process.wait(timeout=timeout)
        except subprocess.TimeoutExpired:
            os.killpg(process.pid, signal.SIGKILL)
            process.wait()
            return row, "TIMEOUT", f"after {timeout} s", time.time() - start
    elapsed = time.time() - start
    status_file = work / "status"
    status = status_file.read_text().split()[0] if status_file.exists() else "ERROR"
    traces = sorted(work.glob("engine_*/trace*.vcd"))
    note = str(traces[0].relative_to(work_root)) if traces else "no trace"
    # Keep the log, status and trace, and drop the rest of the work folder
    shutil.rmtree(dest / "rtl", ignore_errors=True)
    for model in work.glob("model"):
        shutil.rmtree(model, ignore_errors=True)
    return row, status, note, elapsed


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--jobs", type=int, default=2)
    parser.add_argument("--timeout", type=int, default=600)
    parser.add_argument("--ids", default="", help="fault ids, all if empty")
    parser.add_argument("--work", default="build/formal_faults",
                        help="folder for the copies, under the tree")
    parser.add_argument("--clean", action="store_true",
                        help="also run each kind of job on the unchanged RTL")
    opts = parser.parse_args()

    rows = read_table()
    if opts.ids:
        wanted = opts.ids.replace(",", " ").split()
        rows = sorted((r for r in rows if r["id"] in wanted),
                      key=lambda r: wanted.index(r["id"]))

    # The unchanged RTL passes the same assertions in the proofs themselves
    # (make formal), so a clean run is made only when asked for.
    items = list(rows)
    if opts.clean:
        clean = {}
        for row in rows:
            key = (row["job"], row["run"])
            if key not in clean:
                name = f"clean_{Path(row['job']).stem}_{row['run'].replace(' ', '')}"
                clean[key] = dict(row, id=name, old=None, fault="none (clean RTL)")
        items = list(clean.values()) + items

    work_root = ROOT / opts.work
    work_root.mkdir(parents=True, exist_ok=True)
    status = 0
    with concurrent.futures.ThreadPoolExecutor(opts.jobs) as pool:
        futures = [pool.submit(run_row, item, opts.timeout, work_root) for item in items]
        for future in futures:
            row, result, note, elapsed = future.result()
            if row["old"] is None:
                good = result == "PASS"
            else:
                good = result == "FAIL" and note != "no trace"
            if not good:
                status = 1
            print(f"{row['id']:6} {Path(row['job']).stem:26} {row['run']:7} "
                  f"{result:8} {elapsed:6.0f} s  {row['fault']} ({note})",
                  flush=True)
    print("every run ended as expected" if status == 0 else
          "some run did not end as expected")
    return status


if __name__ == "__main__":
    sys.exit(main())
