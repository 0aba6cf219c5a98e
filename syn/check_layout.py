#!/usr/bin/env python3
"""Pass criteria of a layout, read from the flow's reports and results."""

import argparse
import json
import re
import sys
from pathlib import Path

# 384 MHz, in ps
PERIOD_LIMIT = 1e6 / 384

NUMBER = r"-?\d+(?:\.\d+)?(?:[eE][-+]?\d+)?"


class Check:

    def __init__(self):
        self.failures = []

    def fail(self, text):
        self.failures.append(text)
        print(f"FAIL  {text}")

    def read(self, path):
        try:
            return Path(path).read_text()
        except OSError as error:
            self.fail(f"{path}: {error.strerror}")
            return None


def check_status(check, path):
    text = check.read(path)
    if text is None:
        return
    if not re.fullmatch(r"\d+\s*", text):
        check.fail(f"{path}: no exit code")
    elif int(text) == 124:
        check.fail("the flow ran out of time")
    elif int(text) != 0:
        check.fail(f"the flow exited with {int(text)}")


def check_drc(check, reports, logs):
    failures = len(check.failures)
    text = check.read(reports / "5_route_drc.rpt")
    if text is not None and text.strip():
        count = len(re.findall(r"^\s*violation type", text, re.MULTILINE))
        check.fail(f"router DRC report lists {count or 'unparsed'} violations")
    text = check.read(logs / "5_2_route.json")
    if text is not None:
        errors = json.loads(text).get("detailedroute__route__drc_errors")
        if not isinstance(errors, int):
            check.fail("5_2_route.json has no DRC count")
        elif errors:
            check.fail(f"router DRC: {errors} violations")
    if len(check.failures) == failures:
        print("ok    router DRC: 0 violations")


def check_figures(check, reports, corners):
    text = check.read(reports / "6_checks.rpt")
    if text is None:
        return
    figures = {}
    for line in text.splitlines():
        match = re.fullmatch(rf"(\w+)(?: (\w+))? ({NUMBER})", line.strip())
        if not match:
            check.fail(f"6_checks.rpt: unparsed line '{line}'")
            continue
        figures[match.group(1, 2)] = float(match.group(3))

    def figure(name, corner=None):
        value = figures.get((name, corner))
        if value is None:
            check.fail(f"6_checks.rpt has no {name} {corner or ''}".rstrip())
        return value

    nets = figure("signal_nets")
    unrouted = figure("unrouted_nets")
    if nets is not None and unrouted is not None:
        if nets <= 0 or unrouted != 0:
            check.fail(f"{unrouted:.0f} of {nets:.0f} signal nets unrouted")
        else:
            print(f"ok    {nets:.0f} signal nets, every one routed")
    for corner in corners:
        for kind in ("setup", "hold"):
            slack = figure(f"{kind}_slack", corner)
            tns = figure(f"{kind}_tns", corner)
            if slack is None or tns is None:
                continue
            text = f"{kind} at {corner}: worst slack {slack:.2f} ps, TNS {tns:.2f} ps"
            if slack < 0 or tns < 0:
                check.fail(text)
            else:
                print(f"ok    {text}")


def check_metrics(check, logs):
    text = check.read(logs / "6_report.json")
    if text is None:
        return
    metrics = json.loads(text)
    for kind in ("setup", "hold"):
        slack = metrics.get(f"finish__timing__{kind}__ws")
        if not isinstance(slack, (int, float)):
            check.fail(f"6_report.json has no {kind} slack")
        elif slack < 0:
            check.fail(f"final report: {kind} slack {slack:.2f} ps")


def netlist_ports(check, path, top):
    text = check.read(path)
    if text is None:
        return None
    module = re.search(rf"^module {top}\b.*?;(.*?)^endmodule", text, re.MULTILINE | re.DOTALL)
    if not module:
        check.fail(f"{path}: no module {top}")
        return None
    ports = {"input": set(), "output": set()}
    for kind, msb, lsb, name in re.findall(
            r"^\s*(input|output)\s+(?:\[(\d+):(\d+)\]\s+)?(\w+)\s*;", module.group(1),
            re.MULTILINE):
        if msb:
            low, high = sorted((int(msb), int(lsb)))
            ports[kind].update(f"{name}[{bit}]" for bit in range(low, high + 1))
        else:
            ports[kind].add(name)
    return ports


def check_constraints(check, results, top):
    ports = netlist_ports(check, results / "6_final.v", top)
    text = check.read(results / "6_final.sdc")
    if ports is None or text is None:
        return
    clocks = re.findall(
        rf"^create_clock -name (\S+) -period ({NUMBER}) \[get_ports \{{(\S+)\}}\]", text,
        re.MULTILINE)
    if len(clocks) != 1:
        check.fail(f"6_final.sdc: {len(clocks)} clocks, expected one")
        return
    clock, period, clock_port = clocks[0]
    if float(period) > PERIOD_LIMIT:
        check.fail(f"clock {clock} at {period} ps, slower than 384 MHz")
    else:
        print(f"ok    clock {clock} at {float(period):.1f} ps")

    delays = {}
    for line in text.splitlines():
        if not re.match(r"set_(input|output)_delay\b", line):
            continue
        match = re.fullmatch(
            rf"set_(input|output)_delay ({NUMBER}) -clock \[get_clocks \{{{clock}\}}\]"
            r"(?: -clock_fall)? -(min|max) -add_delay \[get_ports \{(\S+)\}\]", line)
        if not match:
            check.fail(f"6_final.sdc: unparsed line '{line}'")
            continue
        kind, _, bound, port = match.groups()
        delays.setdefault((kind, port), set()).add(bound)

    missing = []
    for kind in ("input", "output"):
        for port in sorted(ports[kind] - {clock_port}):
            bounds = delays.get((kind, port), set())
            if bounds != {"min", "max"}:
                missing.append(f"{port} ({kind} {'/'.join(sorted(bounds)) or 'none'})")
    if missing:
        check.fail(f"ports without separate minimum and maximum delays: {len(missing)}, "
                   f"first {', '.join(missing[:4])}")
    else:
        count = len(ports["input"]) + len(ports["output"]) - 1
        print(f"ok    {count} ports, each with a minimum and a maximum delay")


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--status", required=True, help="file with the flow's exit code")
    parser.add_argument("--results", required=True)
    parser.add_argument("--reports", required=True)
    parser.add_argument("--logs", required=True)
    parser.add_argument("--top", default="clm_top")
    parser.add_argument("--corners", default="WC BC")
    opts = parser.parse_args()

    check = Check()
    check_status(check, opts.status)
    check_drc(check, Path(opts.reports), Path(opts.logs))
    check_figures(check, Path(opts.reports), opts.corners.split())
    check_metrics(check, Path(opts.logs))
    check_constraints(check, Path(opts.results), opts.top)

    if check.failures:
        print(f"layout: FAILED, {len(check.failures)} criteria not met")
        return 1
    print("layout: PASSED")
    return 0


if __name__ == "__main__":
    sys.exit(main())
