#!/usr/bin/env python3
"""Runs the tests of dv/tests.txt in every simulator and build asked for."""

import argparse
import heapq
import os
import re
import select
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
    "zones3", "rows1", "ch21z3"
]

# The builds that "all" names in the list. The build of 21 channels and
# three zones runs only the tests that name it.
ALL_BUILDS = [b for b in BUILDS if b != "ch21z3"]

# Any of these in a log fails the run, whatever the exit code
FAIL_LINE = re.compile(r"TEST FAILED|%Error|^\W*error:|assertion failed",
                       re.IGNORECASE | re.MULTILINE)

# Guesses of one core's seconds, used to start the longest work first
COMPILE_GUESS = {"dv/top": 900, "": 150}
RUN_GUESS = {"dv/top": 60, "": 2}


def parse_list(path):
    entries = []
    for number, line in enumerate(Path(path).read_text().splitlines(), 1):
        line = line.split("#", 1)[0].strip()
        if line:
            entries.append((number, line.split()))
    return entries


def build_list(path, number, text):
    """Builds of a column, each with the simulators that its entry names
    after a colon (default:sim+verilator), or None where it names none."""
    if text == "-":
        return []
    chosen = []
    for word in text.split(","):
        word, _, sims = word.partition(":")
        sims = tuple(sims.split("+")) if sims else None
        builds = ALL_BUILDS if word == "all" else [word]
        chosen += [(build, sims) for build in builds]
    unknown = [b for b, _ in chosen if b not in BUILDS]
    if unknown:
        sys.exit(f"{path}:{number}: unknown build {','.join(unknown)}")
    return chosen


def read_tests(path):
    """Tests as (name, folder, builds, CI builds, regression seeds, plusargs)."""
    tests = []
    for number, words in parse_list(path):
        if len(words) < 5:
            sys.exit(f"{path}:{number}: expected <test> <dir> <builds> "
                     "<ci-builds> <regress-seeds>")
        name, tb_dir, builds, ci_builds, seeds = words[:5]
        builds = build_list(path, number, builds)
        if any(sims for _, sims in builds):
            sys.exit(f"{path}:{number}: simulators are named in the "
                     "ci-builds column only")
        builds = [b for b, _ in builds]
        ci_builds = build_list(path, number, ci_builds)
        if any(b not in builds for b, _ in ci_builds):
            sys.exit(f"{path}:{number}: a CI build outside the test's builds")
        try:
            seeds = [int(s) for s in seeds.split(",")]
        except ValueError:
            sys.exit(f"{path}:{number}: seeds are numbers split by commas")
        tests.append((name, tb_dir.rstrip("/"), builds, ci_builds, seeds,
                      words[5:]))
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


class Cores:
    """Cores that the runner may use at once.

    At most --jobs cores are used. Under make -j the runner also takes a
    token of make's job server for every core past the one that make gave
    it, so parallel stages of make ci share the machine without
    oversubscribing it.
    """

    def __init__(self, jobs):
        self.jobs = jobs
        self.used = 0
        self.own_free = True
        self.lock = threading.Lock()
        self.read_fd = self.write_fd = None
        flags = os.environ.get("MAKEFLAGS", "")
        found = re.search(r"--jobserver-auth=(\S+)", flags)
        if not found:
            return
        auth = found.group(1)
        try:
            if auth.startswith("fifo:"):
                fd = os.open(auth[5:], os.O_RDWR | os.O_NONBLOCK)
                self.read_fd = self.write_fd = fd
            else:
                read_fd, write_fd = (int(x) for x in auth.split(","))
                os.fstat(read_fd)
                os.fstat(write_fd)
                self.read_fd, self.write_fd = read_fd, write_fd
        except (OSError, ValueError):
            self.read_fd = self.write_fd = None

    def take(self, count, wait):
        """Takes one core, and up to count - 1 more if they come free soon.

        A build that asks for several cores starts with fewer rather than
        hold some while it waits for the rest, because two runners that
        each held part of what they asked for could wait on each other.
        """
        while True:
            with self.lock:
                if self.used < self.jobs:
                    break
            wait()
        grant = {"own": False, "tokens": b"", "count": 0}
        deadline = None
        while grant["count"] < count:
            with self.lock:
                if self.used + grant["count"] >= self.jobs:
                    break
                if self.own_free:
                    self.own_free = False
                    grant["own"] = True
                    grant["count"] += 1
                    continue
            if self.read_fd is None:
                # no job server, so the cores are ours alone
                grant["count"] += 1
                continue
            token = self._read_token()
            if token:
                grant["tokens"] += token
                grant["count"] += 1
            elif grant["count"] == 0:
                wait()
            else:
                deadline = deadline or time.time() + 10
                if time.time() > deadline:
                    break
        with self.lock:
            self.used += grant["count"]
        return grant

    def _read_token(self):
        try:
            ready, _, _ = select.select([self.read_fd], [], [], 0.2)
            if ready:
                return os.read(self.read_fd, 1)
        except (BlockingIOError, InterruptedError):
            pass
        return b""

    def give(self, grant):
        with self.lock:
            self.used -= grant["count"]
            if grant["own"]:
                self.own_free = True
        if grant["tokens"]:
            os.write(self.write_fd, grant["tokens"])
        grant["tokens"] = b""

    def give_all(self, grants):
        for grant in list(grants):
            if grant["tokens"] and self.write_fd is not None:
                try:
                    os.write(self.write_fd, grant["tokens"])
                except OSError:
                    pass
                grant["tokens"] = b""


LIVE = set()
GRANTS = []
CORES = None


def stop(signum, _frame):
    for process in list(LIVE):
        try:
            os.killpg(process.pid, signal.SIGKILL)
        except ProcessLookupError:
            pass
    if CORES:
        CORES.give_all(GRANTS)
    os._exit(128 + signum)


# A compile or run gets its cores from the runner, so a make that it starts
# (Verilator's build) must not take make's flags or job server
CHILD_ENV = {
    k: v
    for k, v in os.environ.items() if k not in ("MAKEFLAGS", "MFLAGS",
                                                "MAKELEVEL")
}


# A run whose log grows past this is stopped, because a testbench that
# reports an error on every cycle can fill the disk
LOG_LIMIT = 16 * 1024 * 1024


class LogLimit(Exception):
    pass


def run(command, log, timeout):
    """Exit code of a command, None after a time-out, or "log" once its log
    passed LOG_LIMIT."""
    with open(log, "a") as out:
        out.write(f"$ {command}\n")
        out.flush()
        process = subprocess.Popen(command,
                                   shell=True,
                                   stdout=out,
                                   stderr=subprocess.STDOUT,
                                   stdin=subprocess.DEVNULL,
                                   env=CHILD_ENV,
                                   start_new_session=True)
        LIVE.add(process)
        start = time.time()
        try:
            code, cpu = wait_child(process, start + timeout, log)
            out.write(f"\nexit {code} after {time.time() - start:.1f} s, "
                      f"CPU {cpu:.1f} s\n")
            return code
        except subprocess.TimeoutExpired:
            os.killpg(process.pid, signal.SIGKILL)
            process.wait()
            out.write(f"\nTIMEOUT after {timeout} s\n")
            return None
        except LogLimit:
            os.killpg(process.pid, signal.SIGKILL)
            process.wait()
            out.write(f"\nSTOPPED, log over {LOG_LIMIT} bytes\n")
            return "log"
        finally:
            LIVE.discard(process)


def wait_child(process, deadline, log):
    """Exit code and CPU time of a child and everything it waited for."""
    delay = 0.02
    while True:
        pid, status, usage = os.wait4(process.pid, os.WNOHANG)
        if pid:
            process.returncode = os.waitstatus_to_exitcode(status)
            return process.returncode, usage.ru_utime + usage.ru_stime
        if time.time() > deadline:
            raise subprocess.TimeoutExpired(process.args, 0)
        if os.path.getsize(log) > LOG_LIMIT:
            raise LogLimit()
        time.sleep(delay)
        delay = min(2 * delay, 0.5)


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


def compile_group(group, template, out_dir, timeout, cores):
    tb_dir, build, sim = group
    obj = out_dir / sim / build / Path(tb_dir).name / "obj"
    obj.mkdir(parents=True, exist_ok=True)
    log = obj / "compile.log"
    log.write_text("")
    fields = group_fields(tb_dir, build, obj)
    # Four units a core, so that no single large unit is left at the end
    fields.update(build_jobs=cores, build_units=4 * cores)
    code = run(expand(template, **fields), log, timeout)
    if code is None:
        return "compile time-out", log
    if code == "log":
        return "compile log over its limit", log
    if code != 0:
        return f"compile exit {code}", log
    return None, log


def clear_build(obj):
    """Drops a testbench build once its runs are over, keeping its log."""
    for entry in obj.iterdir():
        if entry.name == "compile.log":
            continue
        if entry.is_dir():
            shutil.rmtree(entry, ignore_errors=True)
        else:
            entry.unlink(missing_ok=True)


def run_test(item, template, out_dir, timeout):
    name, tb_dir, build, sim, plusargs, base_seed, several = item
    group_dir = out_dir / sim / build / Path(tb_dir).name
    work = group_dir / (f"{name}.seed{base_seed}" if several else name)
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
    fields = group_fields(tb_dir, build, group_dir / "obj")
    fields.update(seed=seed,
                  work=str(work.resolve()),
                  plusargs=" ".join(shlex.quote(a) for a in args))
    code = run(expand(template, **fields), log, timeout)
    if code is None:
        return "time-out", seed, log
    if code == "log":
        return "stopped, log over its limit", seed, log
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


def guess(table, tb_dir):
    return table.get(tb_dir, table[""])


class Scheduler:
    """Starts compiles and runs as cores come free, longest work first.

    A run waits for the build of its testbench. A compile whose command
    names {build_jobs} gets up to --build-cores cores for the top-level
    testbench and half of them for another, any other compile and every
    run one core.
    """

    def __init__(self, opts, templates, items, cores):
        self.opts = opts
        self.templates = templates
        self.cores = cores
        self.out_dir = Path(opts.out)
        self.cond = threading.Condition()
        self.ready = []
        self.order = 0
        self.active = 0
        self.results = {}
        self.groups = {}
        for item in items:
            self.groups.setdefault((item[1], item[2], item[3]), []).append(item)

    def template(self, group):
        """Compile and run commands of a testbench, build and simulator.

        The Verilator runs of the groups named by --cover use the coverage
        build, so that one build serves both the tests and the coverage.
        """
        tb_dir, build, sim = group
        if sim == "verilator" and (build, tb_dir) in self.opts.cover_groups:
            return self.templates["coverage"]
        return self.templates[sim]

    def push(self, priority, task):
        with self.cond:
            self.order += 1
            heapq.heappush(self.ready, (-priority, self.order, task))
            self.cond.notify_all()

    def wait(self):
        with self.cond:
            self.cond.wait(0.2)

    def finish(self, item, result):
        with self.cond:
            self.results[item] = result
            self.cond.notify_all()

    def start(self):
        for group, runs in self.groups.items():
            longest = max(guess(RUN_GUESS, group[0]) for _ in runs)
            compile_guess = guess(COMPILE_GUESS, group[0])
            if "{build_jobs}" not in self.template(group)[0]:
                compile_guess = 1
            self.push(compile_guess + longest, ("compile", group))
        threading.Thread(target=self.loop, daemon=True).start()

    def loop(self):
        while True:
            with self.cond:
                while not self.ready:
                    if len(self.results) == sum(
                            len(r) for r in self.groups.values()):
                        return
                    self.cond.wait(0.5)
                _, _, task = heapq.heappop(self.ready)
            kind, what = task
            count = 1
            if kind == "compile" and \
                    "{build_jobs}" in self.template(what)[0]:
                # A small testbench spends much of its build in the
                # single-threaded front end, so it gets half the cores
                count = self.opts.build_cores
                if guess(COMPILE_GUESS, what[0]) < 600:
                    count = max(1, count // 2)
            grant = self.cores.take(count, self.wait)
            GRANTS.append(grant)
            with self.cond:
                self.active += 1
            threading.Thread(target=self.work,
                             args=(kind, what, grant),
                             daemon=True).start()

    def work(self, kind, what, grant):
        try:
            if kind == "compile":
                self.compile(what, grant["count"])
            else:
                item, left = what
                result = run_test(item, self.template(item[1:4])[1],
                                  self.out_dir, self.opts.timeout)
                self.finish(item, result)
                with self.cond:
                    left[0] -= 1
                    last = left[0] == 0
                if last and not self.opts.keep:
                    clear_build(left[1])
        finally:
            self.cores.give(grant)
            GRANTS.remove(grant)
            with self.cond:
                self.active -= 1
                self.cond.notify_all()

    def compile(self, group, count):
        error, log = compile_group(group, self.template(group)[0],
                                   self.out_dir, self.opts.timeout, count)
        runs = self.groups[group]
        if error is not None:
            for item in runs:
                self.finish(item, (error, "-", log))
            if not self.opts.keep:
                clear_build(log.parent)
            return
        # A build takes up to 250 MB, and all of them at once do not fit
        # on a small disk
        left = [len(runs), log.parent]
        for item in runs:
            self.push(guess(RUN_GUESS, group[0]), ("run", (item, left)))

    def drain(self):
        """Waits until every job has handed its cores back."""
        with self.cond:
            while self.active:
                self.cond.wait(1)

    def result(self, item):
        with self.cond:
            while item not in self.results:
                self.cond.wait(1)
            return self.results[item]


def main():
    global CORES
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
    parser.add_argument("--build-cores",
                        type=int,
                        default=4,
                        help="cores of one multi-core compile")
    parser.add_argument("--seed", type=int, default=0)
    parser.add_argument("--seeds",
                        default="",
                        help="several values of --seed in one call")
    parser.add_argument("--ci",
                        action="store_true",
                        help="only the builds of each test's CI column")
    parser.add_argument("--ci-form",
                        action="store_true",
                        help="run every test in its CI form (+ci), which "
                        "--ci implies")
    parser.add_argument("--ci-sims",
                        default="",
                        help="with --ci, the simulators of a CI build whose "
                        "entry names none")
    parser.add_argument("--regress",
                        action="store_true",
                        help="each test at the seeds of its regression "
                        "column, counted from --seed")
    parser.add_argument("--cover",
                        default="",
                        help="build:folder pairs whose Verilator runs use "
                        "the coverage build")
    parser.add_argument("--timeout", type=int, default=3600)
    parser.add_argument("--keep",
                        action="store_true",
                        help="keep each testbench build after its runs")
    opts = parser.parse_args()
    opts.jobs = max(1, opts.jobs)
    opts.build_cores = max(1, min(opts.build_cores, opts.jobs))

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
    opts.cover_groups = set()
    for pair in opts.cover.replace(",", " ").split():
        build, _, tb_dir = pair.partition(":")
        opts.cover_groups.add((build, tb_dir.rstrip("/")))
    if opts.cover_groups:
        compile_cmd = os.environ.get("CLM_SIM_coverage_COMPILE")
        run_cmd = os.environ.get("CLM_SIM_coverage_RUN")
        if not compile_cmd or not run_cmd:
            sys.exit("no commands for the coverage build (run through make)")
        templates["coverage"] = (compile_cmd, run_cmd)
    # --sims can narrow a CI run to one simulator
    ci_sims = [s for s in opts.ci_sims.split() if s in sims] \
        if opts.ci_sims else sims
    given_seeds = [int(s) for s in opts.seeds.replace(",", " ").split()]
    given_seeds = given_seeds or [opts.seed]

    # One core a run, so the reference model's numeric library must not
    # start a thread for every core of the machine
    for name in ("OMP_NUM_THREADS", "OPENBLAS_NUM_THREADS", "MKL_NUM_THREADS"):
        CHILD_ENV[name] = "1"

    tests = read_tests(opts.list)
    want_tests = set(opts.tests.replace(",", " ").split())
    want_builds = set(opts.builds.replace(",", " ").split())
    want_dirs = {d.rstrip("/") for d in opts.dirs.replace(",", " ").split()}
    several = opts.regress or len(given_seeds) > 1
    # The longest tests run fewer lines or shots in their CI form
    form = ("+ci",) if opts.ci or opts.ci_form else ()
    items = []
    for name, tb_dir, builds, ci_builds, test_seeds, plusargs in tests:
        named = {s for _, more in ci_builds for s in more or ()}
        unknown = sorted(s for s in named
                         if f"CLM_SIM_{s.replace('-', '_')}_RUN" not in os.environ)
        if opts.ci and unknown:
            sys.exit(f"{name}: unknown simulator {' '.join(unknown)} in its "
                     "ci-builds column")
        if want_tests and name not in want_tests:
            continue
        if want_dirs and tb_dir not in want_dirs:
            continue
        if opts.ci and "default" in builds and \
                "default" not in (b for b, _ in ci_builds):
            sys.exit(f"{name}: every test of the default build runs in CI")
        # The regression's seeds count from --seed, which is 0 unless given
        seeds = ([s + opts.seed for s in test_seeds]
                 if opts.regress else given_seeds)
        chosen = ci_builds if opts.ci else [(b, None) for b in builds]
        for build, named_sims in chosen:
            if want_builds and build not in want_builds:
                continue
            run_sims = sims
            if opts.ci:
                run_sims = [s for s in sims if s in (named_sims or ci_sims)]
            for sim in run_sims:
                for seed in seeds:
                    items.append((name, tb_dir, build, sim,
                                  tuple(plusargs) + form, seed, several))
    if not items:
        print("no test selected")
        print("0 passed, 0 failed")
        return 1

    known = read_known(opts.known)
    start = time.time()
    CORES = Cores(opts.jobs)
    scheduler = Scheduler(opts, templates, items, CORES)
    scheduler.start()
    passed = failed = expected = 0
    for item in items:
        name, _, build, sim, _, base_seed, several = item
        error, seed, log = scheduler.result(item)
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
        if several:
            line += f" SEED={base_seed}"
        if status != "PASS":
            line += f" ({error}; {log})"
        print(line, flush=True)
    scheduler.drain()

    print(f"{len(items)} runs, {expected} known failures")
    print(f"run time {time.time() - start:.0f} s")
    print(f"{passed} passed, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
