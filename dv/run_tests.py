#!/usr/bin/env python3
"""Runs the tests of dv/tests.txt in every simulator and build asked for."""

import argparse
import concurrent.futures
import os
import re
import shlex
import shutil
import signal
import subprocess
import sys
import threading
import time
import zlib
from pathlib import Path

BUILDS = [
    "default", "ch1", "ch4", "ch32", "spads4", "spads12", "win8", "zones1",
    "zones3", "rows1"
]

# Any of these in a log fails the run, whatever the exit code
FAIL_LINE = re.compile(r"TEST FAILED|%Error|^\W*error:|assertion failed",
                       re.IGNORECASE | re.MULTILINE)


def parse_list(path):
    entries = []
    for number, line in enumerate(Path(path).read_text().splitlines(), 1):
        line = line.split("#", 1)[0].strip()
        if line:
            entries.append((number, line.split()))
    return entries


def read_tests(path):
    tests = []
    for number, words in parse_list(path):
        if len(words) < 3:
            sys.exit(f"{path}:{number}: expected <test> <dir> <builds>")
        name, tb_dir, builds = words[:3]
        chosen = BUILDS if builds == "all" else builds.split(",")
        unknown = [b for b in chosen if b not in BUILDS]
        if unknown:
            sys.exit(f"{path}:{number}: unknown build {','.join(unknown)}")
        tests.append((name, tb_dir.rstrip("/"), chosen, words[3:]))
    return tests


def read_known(path):
    known = []
    if not Path(path).exists():
        return known
    for number, words in parse_list(path):
        if len(words) < 4:
            sys.exit(f"{path}:{number}: expected <test> <build> <sim> <reason>")
        known.append(tuple(words[:3]))
    return known


def is_known(known, test, build, sim):
    return any(
        t == test and b in ("all", build) and s in ("all", sim)
        for t, b, s in known)


def expand(template, **fields):
    return re.sub(r"\{(\w+)\}",
                  lambda m: str(fields.get(m.group(1), m.group(0))), template)


LIVE = set()


def stop(signum, _frame):
    for process in list(LIVE):
        try:
            os.killpg(process.pid, signal.SIGKILL)
        except ProcessLookupError:
            pass
    os._exit(128 + signum)


def run(command, log, timeout):
    with open(log, "a") as out:
        out.write(f"$ {command}\n")
        out.flush()
        process = subprocess.Popen(command,
                                   shell=True,
                                   stdout=out,
                                   stderr=subprocess.STDOUT,
                                   stdin=subprocess.DEVNULL,
                                   start_new_session=True)
        LIVE.add(process)
        start = time.time()
        try:
            code = process.wait(timeout=timeout)
            out.write(f"\nexit {code} after {time.time() - start:.1f} s\n")
            return code
        except subprocess.TimeoutExpired:
            os.killpg(process.pid, signal.SIGKILL)
            process.wait()
            out.write(f"\nTIMEOUT after {timeout} s\n")
            return None
        finally:
            LIVE.discard(process)


def compile_group(group, templates, out_dir, timeout):
    tb_dir, build, sim = group
    obj = out_dir / sim / build / Path(tb_dir).name / "obj"
    obj.mkdir(parents=True, exist_ok=True)
    log = obj / "compile.log"
    log.write_text("")
    fields = group_fields(tb_dir, build, obj)
    code = run(expand(templates[sim][0], **fields), log, timeout)
    if code is None:
        return "compile time-out", log
    if code != 0:
        return f"compile exit {code}", log
    return None, log


def group_fields(tb_dir, build, obj):
    files = f"-f rtl/build_{build}.f -f {tb_dir}/files.f"
    dpi = f"{tb_dir}/dpi.c" if Path(tb_dir, "dpi.c").exists() else ""
    return {
        "files": files,
        "top": "tb_" + Path(tb_dir).name,
        "dpi": dpi,
        "dpi_obj": str(obj.resolve() / "dpi.o") if dpi else "",
        "obj": str(obj.resolve()),
        "build": build,
    }


def clear_build(obj):
    """Drops a testbench build once its runs are over, keeping its log."""
    for entry in obj.iterdir():
        if entry.name == "compile.log":
            continue
        if entry.is_dir():
            shutil.rmtree(entry, ignore_errors=True)
        else:
            entry.unlink(missing_ok=True)


def run_test(item, templates, out_dir, timeout, base_seed):
    name, tb_dir, build, sim, plusargs = item
    work = out_dir / sim / build / Path(tb_dir).name / name
    work.mkdir(parents=True, exist_ok=True)
    log = work / "run.log"
    log.write_text("")
    seed = (zlib.crc32(f"{name}/{build}".encode()) + base_seed) % 2**31 + 1
    gen = Path(tb_dir, "gen.py")
    if gen.exists():
        command = (f"python3 {gen} --test {name} --build {build} "
                   f"--seed {seed} --out {work.resolve()}")
        code = run(command, log, timeout)
        if code != 0:
            return "gen.py failed", seed, log
    args = [f"+dir={work.resolve()}", f"+seed={seed}", f"+test={name}"]
    args += plusargs
    fields = group_fields(tb_dir, build, work.parent / "obj")
    fields.update(seed=seed,
                  work=str(work.resolve()),
                  plusargs=" ".join(shlex.quote(a) for a in args))
    code = run(expand(templates[sim][1], **fields), log, timeout)
    if code is None:
        return "time-out", seed, log
    text = log.read_text(errors="replace")
    if code != 0:
        return f"exit {code}", seed, log
    if FAIL_LINE.search(text):
        return "error in log", seed, log
    # Verilator runs on past $finish to the end of the time step
    text = text.split("Verilog $finish", 1)[0]
    if not re.search(r"^TEST PASSED\s*$", text, re.MULTILINE):
        return "no TEST PASSED", seed, log
    return None, seed, log


def main():
    signal.signal(signal.SIGTERM, stop)
    signal.signal(signal.SIGINT, stop)
    parser = argparse.ArgumentParser()
    parser.add_argument("--list", default="dv/tests.txt")
    parser.add_argument("--known", default="dv/known_failures.txt")
    parser.add_argument("--tests", default="")
    parser.add_argument("--builds", default="")
    parser.add_argument("--sims", default="")
    parser.add_argument("--dirs", default="", help="testbench folders")
    parser.add_argument("--out", default="build/test")
    parser.add_argument("--jobs", type=int, default=os.cpu_count())
    parser.add_argument("--seed", type=int, default=0)
    parser.add_argument("--timeout", type=int, default=3600)
    parser.add_argument("--keep",
                        action="store_true",
                        help="keep each testbench build after its runs")
    opts = parser.parse_args()

    sims = (opts.sims or os.environ.get("CLM_SIMS", "")).split()
    templates = {}
    for sim in sims:
        key = "CLM_SIM_" + sim.replace("-", "_")
        compile_cmd = os.environ.get(key + "_COMPILE")
        run_cmd = os.environ.get(key + "_RUN")
        if not compile_cmd or not run_cmd:
            sys.exit(f"no commands for simulator '{sim}' (run through make)")
        templates[sim] = (compile_cmd, run_cmd)
    if not sims:
        sys.exit("no simulator given")

    want_tests = set(opts.tests.replace(",", " ").split())
    want_builds = set(opts.builds.replace(",", " ").split())
    want_dirs = {d.rstrip("/") for d in opts.dirs.replace(",", " ").split()}
    items = []
    for name, tb_dir, builds, plusargs in read_tests(opts.list):
        if want_tests and name not in want_tests:
            continue
        if want_dirs and tb_dir not in want_dirs:
            continue
        for build in builds:
            if want_builds and build not in want_builds:
                continue
            for sim in sims:
                items.append((name, tb_dir, build, sim, tuple(plusargs)))
    if not items:
        print("no test selected")
        print("0 passed, 0 failed")
        return 1

    known = read_known(opts.known)
    out_dir = Path(opts.out)
    start = time.time()
    # Quick builds first, so their runs can start
    groups = sorted({(i[1], i[2], i[3]) for i in items},
                    key=lambda g: (g[2] == "verilator", g[2], g[0], g[1]))
    # Builds use two cores each, so half as many run at once. Runs have
    # their own pool and start as soon as their testbench is built.
    builders = concurrent.futures.ThreadPoolExecutor(max(1, opts.jobs // 2))
    with builders, concurrent.futures.ThreadPoolExecutor(opts.jobs) as pool:

        def build_and_submit(group):
            error, log = compile_group(group, templates, out_dir, opts.timeout)
            runs = {}
            if error is None:
                for item in items:
                    if (item[1], item[2], item[3]) == group:
                        runs[item] = pool.submit(run_test, item, templates,
                                                 out_dir, opts.timeout,
                                                 opts.seed)
            if not opts.keep:
                # A build takes up to 250 MB, and all of them at once do
                # not fit on a small disk
                left = [len(runs)]
                lock = threading.Lock()

                def done(_future):
                    with lock:
                        left[0] -= 1
                        last = left[0] == 0
                    if last:
                        clear_build(log.parent)

                if runs:
                    for future in runs.values():
                        future.add_done_callback(done)
                else:
                    clear_build(log.parent)
            return error, log, runs

        built = {g: builders.submit(build_and_submit, g) for g in groups}
        passed = failed = expected = 0
        for item in items:
            name, tb_dir, build, sim, _ = item
            error, log, runs = built[(tb_dir, build, sim)].result()
            seed = "-"
            if error is None:
                error, seed, log = runs[item].result()
            xfail = is_known(known, name, build, sim)
            if error is None and not xfail:
                status, passed = "PASS", passed + 1
            elif error is None:
                status, failed = "XPASS", failed + 1
                error = "listed as a known failure"
            elif xfail:
                status, expected = "XFAIL", expected + 1
            else:
                status, failed = "FAIL", failed + 1
            line = f"{status:5} {name} {build} {sim} seed={seed}"
            if status != "PASS":
                line += f" ({error}; {log})"
            print(line, flush=True)

    print(f"{expected} known failures")
    print(f"run time {time.time() - start:.0f} s")
    print(f"{passed} passed, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
