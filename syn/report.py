#!/usr/bin/env python3
"""Cell and SRAM figures from the flow's synthesis statistics reports."""

import argparse
import re
import sys

TOP = "gw_top"
CELL_LIMIT = 50000
KECCAK_BUDGET = 5000
RIPEMD_BUDGET = 3500
LOGUP_BUDGET = 25000
MACRO_BYTE_LIMIT = 64 * 1024

# Area targets per unit, in standard cells. They guide the breakdown and
# never fail the run.
TARGETS = {
    "regs": 2000,
    "desc": 4000,
    "rdma": 3000,
    "pad": 1300,
    "sched": 1800,
    "round": 4000,
    "decomp": 4300,
    "mult": 8500,
    "fenc": 9900,
    "tile": 4500,
    "wdma": 4000,
}

MACRO_RE = re.compile(r"^fake(?:ram|regfile)\w*?_(\d+)x(\d+)$")
HEADER_RE = re.compile(r"^=== (.+) ===$")
CELLS_RE = re.compile(r"^\s+(\d+)\s+\S+\s+cells$")
TYPE_RE = re.compile(r"^\s+(\d+)\s+\S+\s+(\S+)$")
SUBMODULES_RE = re.compile(r"^\s+(\d+)\s+\S+\s+submodules$")
CHILD_RE = re.compile(r"^\s+(\d+)\s+\S+\s{3,}(\S+)$")
# Lines of a module section that carry no cell figure
OTHER_RE = re.compile(
    r"^\s+(\d+\s+\S*\s*(wires|wire bits|public wires|public wire bits|ports|port bits)"
    r"|\+-+.*|\|.*|Chip area.*|of which used.*)$")


class ReportError(Exception):
    pass


def parse(path):
    """Local cell counts by type and submodule for every module, and the
    total of the design hierarchy section if there is one."""
    try:
        with open(path, encoding="utf-8") as handle:
            lines = handle.read().splitlines()
    except OSError as error:
        raise ReportError(f"cannot read {path}: {error}") from error

    modules = {}
    hierarchy_total = None
    current = None
    in_children = False
    for number, line in enumerate(lines, 1):
        header = HEADER_RE.match(line)
        if header:
            current = header.group(1)
            in_children = False
            if current != "design hierarchy":
                modules[current] = {"cells": None, "types": {}, "children": {}}
            continue
        if current is None:
            continue

        if current == "design hierarchy":
            match = CELLS_RE.match(line)
            if match and hierarchy_total is None:
                hierarchy_total = int(match.group(1))
            continue

        entry = modules[current]
        if not line.strip():
            in_children = False
            continue
        if SUBMODULES_RE.match(line):
            in_children = True
            continue
        match = CELLS_RE.match(line)
        if match:
            entry["cells"] = int(match.group(1))
            continue
        match = CHILD_RE.match(line) if in_children else None
        if match:
            entry["children"][match.group(2)] = int(match.group(1))
            continue
        match = TYPE_RE.match(line)
        if match and entry["cells"] is not None:
            entry["types"][match.group(2)] = int(match.group(1))
            continue
        if not OTHER_RE.match(line):
            raise ReportError(f"{path}:{number}: unparsed line: {line.strip()}")

    if TOP not in modules:
        raise ReportError(f"no section for {TOP} in {path}")
    for name, entry in modules.items():
        if entry["cells"] is None:
            # A module of instances only prints no cell line
            if entry["types"]:
                raise ReportError(f"{path}: {name} lists cell types without a cell count")
            entry["cells"] = 0
        listed = sum(entry["types"].values())
        if listed != entry["cells"]:
            raise ReportError(
                f"{path}: {name} has {entry['cells']} cells but {listed} listed by type")
    return modules, hierarchy_total


def local_figures(entry):
    """Standard cells, flops, macros and macro bytes, submodules excluded."""
    cells = 0
    flops = 0
    macro_bytes = 0
    macros = 0
    for cell_type, count in entry["types"].items():
        macro = MACRO_RE.match(cell_type)
        if macro:
            depth, width = int(macro.group(1)), int(macro.group(2))
            macro_bytes += count * depth * width // 8
            macros += count
        else:
            cells += count
            if cell_type.startswith("DFF"):
                flops += count
    return cells, flops, macros, macro_bytes


def rolled_up(modules, name, seen=()):
    if name in seen:
        raise ReportError(f"hierarchy loop at {name}")
    if name not in modules:
        raise ReportError(f"no section for submodule {name}")
    entry = modules[name]
    total = list(local_figures(entry))
    for child, count in entry["children"].items():
        sub = rolled_up(modules, child, seen + (name,))
        total = [a + count * b for a, b in zip(total, sub)]
    return total


def unit_name(module):
    base = module.split("$", 1)[0]
    return base[3:] if base.startswith("gw_") else base


def flat_figures(path):
    modules, _ = parse(path)
    if modules[TOP]["children"] or len(modules) != 1:
        raise ReportError(f"{path} is not a flat netlist of {TOP}")
    return local_figures(modules[TOP])


def breakdown(path):
    modules, hierarchy_total = parse(path)
    if hierarchy_total is None:
        raise ReportError(f"no design hierarchy total in {path}")
    if not modules[TOP]["children"]:
        raise ReportError(f"{TOP} lists no units in {path}")
    rows = []
    for child, count in sorted(modules[TOP]["children"].items()):
        if count != 1:
            raise ReportError(f"{child} is placed {count} times under {TOP}")
        rows.append((unit_name(child), rolled_up(modules, child)))
    rows.append(("top", list(local_figures(modules[TOP]))))
    total = rolled_up(modules, TOP)
    if total[0] + total[2] != hierarchy_total:
        raise ReportError(f"units add up to {total[0] + total[2]} cells, "
                          f"the hierarchy total is {hierarchy_total}")
    order = list(TARGETS) + ["top"]
    rows.sort(key=lambda row: (order.index(row[0]) if row[0] in order else len(order), row[0]))
    return rows, total


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--flat", help="statistics of the flat run")
    parser.add_argument("--units", help="statistics of the run with units kept")
    parser.add_argument("--keccak", help="statistics of the flat run with the Keccak path")
    parser.add_argument("--ripemd", help="statistics of the flat run with the RIPEMD-160 path")
    parser.add_argument("--full", help="statistics of the flat run with every path")
    parser.add_argument("--logup", help="statistics of the flat run with the logUp path")
    parser.add_argument("--fullx", help="statistics of the flat run with every path, logUp included")
    args = parser.parse_args()
    failures = []

    if args.flat:
        try:
            cells, flops, macros, macro_bytes = flat_figures(args.flat)
            cells_ok = cells < CELL_LIMIT
            bytes_ok = macro_bytes <= MACRO_BYTE_LIMIT
            print(f"flat synthesis of {TOP}: {cells} standard cells ({flops} flops), "
                  f"limit under {CELL_LIMIT}: {'pass' if cells_ok else 'FAIL'}")
            print(f"SRAM macros: {macros}, {macro_bytes} bytes, limit {MACRO_BYTE_LIMIT}: "
                  f"{'pass' if bytes_ok else 'FAIL'}")
            if not cells_ok:
                failures.append(f"{cells} standard cells, the limit is under {CELL_LIMIT}")
            if not bytes_ok:
                failures.append(f"{macro_bytes} bytes of SRAM macros, the limit is "
                                f"{MACRO_BYTE_LIMIT}")
        except ReportError as error:
            failures.append(str(error))
    else:
        failures.append("no flat run, so the cell and SRAM limits are not judged")

    # Builds with later paths are reported against the limit and judged only
    # on their SRAM
    builds = [
        (args.keccak, "with the Keccak path", "Keccak", KECCAK_BUDGET),
        (args.ripemd, "with the RIPEMD-160 path", "RIPEMD-160", RIPEMD_BUDGET),
        (args.full, "with every path", None, None),
        (args.logup, "with the logUp path", "logUp", LOGUP_BUDGET),
        (args.fullx, "with every path, logUp included", None, None),
    ]
    for path, build, share_name, budget in builds:
        if not path:
            continue
        try:
            cells, flops, macros, macro_bytes = flat_figures(path)
            bytes_ok = macro_bytes <= MACRO_BYTE_LIMIT
            over = "at or over the limit" if cells >= CELL_LIMIT else "under the limit"
            print(f"flat synthesis {build}: {cells} standard cells ({flops} flops), "
                  f"{over} of {CELL_LIMIT} (reported, the default build is judged)")
            if args.flat and share_name:
                share = cells - flat_figures(args.flat)[0]
                print(f"{share_name} share: {share} standard cells, budget {budget}: "
                      f"{'within' if share <= budget else 'over'}")
            print(f"SRAM macros {build}: {macros}, {macro_bytes} bytes, "
                  f"limit {MACRO_BYTE_LIMIT}: {'pass' if bytes_ok else 'FAIL'}")
            if not bytes_ok:
                failures.append(f"{macro_bytes} bytes of SRAM macros {build}, "
                                f"the limit is {MACRO_BYTE_LIMIT}")
        except ReportError as error:
            failures.append(str(error))

    if args.units:
        try:
            rows, total = breakdown(args.units)
            print()
            print("Per-unit breakdown (units kept, no pass-through buffers). "
                  "It is a guide only; the flat figure above is the one that counts.")
            print(f"{'unit':<8} {'cells':>7} {'flops':>6} {'target':>7}")
            for name, (unit_cells, unit_flops, _, _) in rows:
                target = TARGETS.get(name)
                mark = "  over" if target is not None and unit_cells > target else ""
                target_text = f"{target:>7}" if target is not None else f"{'-':>7}"
                print(f"{name:<8} {unit_cells:>7} {unit_flops:>6} {target_text}{mark}")
            print(f"{'total':<8} {total[0]:>7} {total[1]:>6} {sum(TARGETS.values()):>7}")
        except ReportError as error:
            failures.append(str(error))

    for failure in failures:
        print(f"report: {failure}", file=sys.stderr)
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
