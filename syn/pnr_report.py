#!/usr/bin/env python3
"""Routing, DRC, timing and port constraint checks from the flow's reports."""

import argparse
import json
import os
import re
import sys

CORNERS = ("WC", "BC")
CLOCK_PORT = "clk"

NETS_RE = re.compile(r"^nets (\d+) unrouted (\d+)$")
SLACK_HEADER_RE = re.compile(r"^corner (\S+) (setup|hold)$")
GROUP_SLACK_RE = re.compile(r"^(\S+)\s+(-?\d+(?:\.\d+)?)$")
PORT_RE = re.compile(r"^\s*(input|output|inout)\s+(?:\[(\d+):(\d+)\]\s+)?(\\\S+|\w+)\s*;")
# The flow writes one line without -min or -max where the two are equal
DELAY_RE = re.compile(r"^set_(input|output)_delay\s(?:.*-(min|max)\s)?.*\[get_ports \{(.+)\}\]$")
DELAY_VALUE_RE = re.compile(r"^set_(?:input|output)_delay\s+(-?\d+(?:\.\d+)?)\s")
BUDGET_RE = re.compile(r"^set \{?port_budget\((input|output),(.+)\)\}? \{(-?\d+\.\d) (-?\d+\.\d)\}$")
# Written budgets have one decimal, the flow's SDC four
BUDGET_TOLERANCE = 0.051
CLOCK_RE = re.compile(r"^create_clock\s.*\[get_ports \{(.+)\}\]$")
PEAK_RE = re.compile(r"Peak memory: (\d+)KB")


class ReportError(Exception):
    pass


def read_lines(path):
    try:
        with open(path, encoding="utf-8") as handle:
            return handle.read().splitlines()
    except OSError as error:
        raise ReportError(f"cannot read {path}: {error}") from error


def metric(metrics, path, key):
    if key not in metrics:
        raise ReportError(f"no {key} in {path}")
    return metrics[key]


def read_metrics(path):
    try:
        with open(path, encoding="utf-8") as handle:
            return json.load(handle)
    except (OSError, ValueError) as error:
        raise ReportError(f"cannot read {path}: {error}") from error


def drc_violations(logs, reports):
    """Router DRC count from the flow's metrics, checked against its report."""
    path = os.path.join(logs, "5_2_route.json")
    metrics = read_metrics(path)
    count = int(metric(metrics, path, "detailedroute__route__drc_errors"))
    drc_report = os.path.join(reports, "5_route_drc.rpt")
    listed = sum(1 for line in read_lines(drc_report) if line.strip().startswith("violation type"))
    if listed != count:
        raise ReportError(f"{path} gives {count} DRC violations, {drc_report} lists {listed}")
    return count


def peak_memory(logs):
    """Largest peak memory of any flow step, in KB, from the step logs."""
    try:
        names = sorted(name for name in os.listdir(logs) if name.endswith(".log"))
    except OSError as error:
        raise ReportError(f"cannot list {logs}: {error}") from error
    peaks = []
    for name in names:
        for line in read_lines(os.path.join(logs, name)):
            peaks += [int(kb) for kb in PEAK_RE.findall(line)]
    if not peaks:
        raise ReportError(f"no peak memory in the step logs of {logs}")
    return max(peaks)


def signoff_figures(reports):
    """Unrouted nets, and worst slack by corner and check."""
    path = os.path.join(reports, "6_signoff.rpt")
    nets = None
    slacks = {}
    current = None
    for number, line in enumerate(read_lines(path), 1):
        text = line.strip()
        match = NETS_RE.match(text)
        if match:
            nets = int(match.group(1)), int(match.group(2))
            continue
        header = SLACK_HEADER_RE.match(text)
        if header:
            current = (header.group(1), header.group(2))
            slacks[current] = []
            continue
        if not text or text.startswith("Group") or set(text) == {"-"} or text == "No paths found.":
            continue
        match = GROUP_SLACK_RE.match(text)
        if current is None or not match:
            raise ReportError(f"{path}:{number}: unparsed line: {text}")
        slacks[current].append(float(match.group(2)))
    if nets is None:
        raise ReportError(f"no net count in {path}")
    worst = {}
    for corner in CORNERS:
        for check in ("setup", "hold"):
            values = slacks.get((corner, check))
            if values is None:
                raise ReportError(f"no {check} section for corner {corner} in {path}")
            if not values:
                raise ReportError(f"no constrained {check} path at corner {corner} in {path}")
            worst[(corner, check)] = min(values)
    return nets, worst


def port_bits(netlist, top):
    """Every port bit of the top module, by direction."""
    bits = {"input": set(), "output": set(), "inout": set()}
    in_top = False
    for line in read_lines(netlist):
        if re.match(rf"^module {re.escape(top)}\b", line):
            in_top = True
            continue
        if in_top and line.startswith("endmodule"):
            break
        match = PORT_RE.match(line) if in_top else None
        if not match:
            continue
        direction, msb, lsb, name = match.groups()
        name = name[1:] if name.startswith("\\") else name
        if msb is None:
            bits[direction].add(name)
        else:
            low, high = sorted((int(msb), int(lsb)))
            bits[direction].update(f"{name}[{index}]" for index in range(low, high + 1))
    if not bits["input"] and not bits["output"]:
        raise ReportError(f"no ports of {top} in {netlist}")
    return bits


def port_constraints(sdc):
    """Ports with a clock, and the min and max delays set on each port."""
    clocks = set()
    delays = {}
    for number, line in enumerate(read_lines(sdc), 1):
        match = CLOCK_RE.match(line)
        if match:
            clocks.update(match.group(1).split())
            continue
        match = DELAY_RE.match(line)
        if match:
            direction, bound, ports = match.groups()
            value = DELAY_VALUE_RE.match(line)
            if not value:
                raise ReportError(f"{sdc}:{number}: no delay value: {line}")
            for port in ports.split():
                for each in (bound,) if bound else ("min", "max"):
                    delays.setdefault((direction, port), {}).setdefault(each, set()).add(float(value.group(1)))
    return clocks, delays


def read_budget(path):
    """Max and min delay of every port bit in a unit's budget file."""
    budget = {}
    for number, line in enumerate(read_lines(path), 1):
        if not line or line.startswith("#"):
            continue
        match = BUDGET_RE.match(line)
        if not match:
            raise ReportError(f"{path}:{number}: unparsed line: {line}")
        direction, port, delay_max, delay_min = match.groups()
        budget[(direction, port)] = {"max": float(delay_max), "min": float(delay_min)}
    if not budget:
        raise ReportError(f"no port budgets in {path}")
    return budget


def budget_mismatches(bits, delays, budget):
    """Port bits whose delays in the layout's SDC are not those of the budget."""
    wrong = []
    for direction in ("input", "output"):
        for port in sorted(bits[direction]):
            expected = budget.get((direction, port))
            if expected is None:
                if not (direction == "input" and port == CLOCK_PORT):
                    wrong.append(f"{port} ({direction}, not in the budget)")
                continue
            for bound in ("min", "max"):
                values = delays.get((direction, port), {}).get(bound, set())
                if not values or any(abs(value - expected[bound]) > BUDGET_TOLERANCE for value in values):
                    found = ", ".join(f"{value:.1f}" for value in sorted(values)) or "none"
                    wrong.append(f"{port} ({direction}, {bound} delay {found}, budget {expected[bound]:.1f})")
    return wrong


def unconstrained_ports(bits, clocks, delays):
    missing = []
    if bits["inout"]:
        missing += sorted(f"{port} (inout)" for port in bits["inout"])
    for direction in ("input", "output"):
        for port in sorted(bits[direction]):
            if direction == "input" and port in clocks:
                continue
            bounds = delays.get((direction, port), set())
            for bound in ("min", "max"):
                if bound not in bounds:
                    missing.append(f"{port} ({direction}, no {bound} delay)")
    if CLOCK_PORT not in clocks:
        missing.append(f"{CLOCK_PORT} (no clock)")
    return missing


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--top", required=True, help="design name of the layout")
    parser.add_argument("--budget", help="port budget file of a unit top, whose delays the layout must carry")
    parser.add_argument("work", help="flow work folder of the layout")
    args = parser.parse_args()

    base = ("asap7", args.top, "base")
    logs = os.path.join(args.work, "logs", *base)
    reports = os.path.join(args.work, "reports", *base)
    results = os.path.join(args.work, "results", *base)
    failures = []

    print(f"layout of {args.top}")
    try:
        drc = drc_violations(logs, reports)
        print(f"  router DRC violations: {drc}")
        if drc:
            failures.append(f"{drc} router DRC violations")
    except ReportError as error:
        failures.append(str(error))

    try:
        print(f"  peak memory of a flow step: {peak_memory(logs) / 1024 ** 2:.1f} GB")
    except ReportError as error:
        failures.append(str(error))

    try:
        (nets, unrouted), worst = signoff_figures(reports)
        print(f"  nets: {nets}, unrouted: {unrouted}")
        if unrouted:
            failures.append(f"{unrouted} unrouted nets")
        for corner in CORNERS:
            setup, hold = worst[(corner, "setup")], worst[(corner, "hold")]
            print(f"  corner {corner}: worst setup slack {setup:.1f} ps, worst hold slack {hold:.1f} ps")
            for check, slack in (("setup", setup), ("hold", hold)):
                if slack < 0:
                    failures.append(f"negative {check} slack at {corner}: {slack:.1f} ps")
    except ReportError as error:
        failures.append(str(error))

    try:
        bits = port_bits(os.path.join(results, "6_final.v"), args.top)
        clocks, delays = port_constraints(os.path.join(results, "6_final.sdc"))
        missing = unconstrained_ports(bits, clocks, delays)
        count = len(bits["input"]) + len(bits["output"])
        print(f"  port bits {count}, without a min and a max delay {len(missing)}")
        for port in missing[:10]:
            print(f"    {port}")
        if missing:
            failures.append(f"{len(missing)} port constraints missing")
        if args.budget:
            wrong = budget_mismatches(bits, delays, read_budget(args.budget))
            print(f"  port bits off their budget in {args.budget}: {len(wrong)}")
            for port in wrong[:10]:
                print(f"    {port}")
            if wrong:
                failures.append(f"{len(wrong)} port delays off the budget")
    except ReportError as error:
        failures.append(str(error))

    for failure in failures:
        print(f"pnr: {args.top}: {failure}", file=sys.stderr)
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
