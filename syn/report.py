#!/usr/bin/env python3
"""Per-unit cell and macro figures from the synthesis statistics report."""

import argparse
import re
import sys

TOP = "gw_top"
CELL_LIMIT = 50000
MACRO_BYTE_LIMIT = 64 * 1024

# Plan figures per unit, in standard cells
BUDGETS = {
    "regs": 2500,
    "desc": 3000,
    "rdma": 3500,
    "pad": 1500,
    "sched": 1600,
    "round": 3000,
    "decomp": 4300,
    "mult": 7500,
    "fenc": 12000,
    "tile": 3000,
    "wdma": 4000,
    "top": 1000,
}

MACRO_RE = re.compile(r"^fake(?:ram|regfile)\w*?_(\d+)x(\d+)$")
HEADER_RE = re.compile(r"^=== (.+) ===$")
CELLS_RE = re.compile(r"^\s+(\d+)\s+\S+\s+cells$")
TYPE_RE = re.compile(r"^\s+(\d+)\s+\S+\s+(\S+)$")
SUBMODULES_RE = re.compile(r"^\s+(\d+)\s+\S+\s+submodules$")
CHILD_RE = re.compile(r"^\s+(\d+)\s+\S+\s{3,}(\S+)$")


class ReportError(Exception):
    pass


def parse(path):
    """Local cell counts by type and submodule for every module, and the
    total of the design hierarchy section."""
    try:
        with open(path, encoding="utf-8") as handle:
            lines = handle.read().splitlines()
    except OSError as error:
        raise ReportError(f"cannot read {path}: {error}") from error

    modules = {}
    hierarchy_total = None
    current = None
    in_children = False
    for line in lines:
        header = HEADER_RE.match(line)
        if header:
            name = header.group(1)
            in_children = False
            if name == "design hierarchy":
                current = "design hierarchy"
            else:
                current = name
                modules[name] = {"cells": None, "types": {}, "children": {}}
            continue
        if current is None:
            continue

        if current == "design hierarchy":
            match = CELLS_RE.match(line)
            if match and hierarchy_total is None:
                hierarchy_total = int(match.group(1))
            continue

        entry = modules[current]
        if SUBMODULES_RE.match(line):
            in_children = True
            continue
        if not line.strip():
            in_children = False
            continue
        match = CELLS_RE.match(line)
        if match:
            entry["cells"] = int(match.group(1))
            continue
        if line.strip().startswith("Chip area"):
            in_children = False
            continue
        match = CHILD_RE.match(line) if in_children else None
        if match:
            entry["children"][match.group(2)] = int(match.group(1))
            continue
        match = TYPE_RE.match(line)
        if match and entry["cells"] is not None:
            entry["types"][match.group(2)] = int(match.group(1))

    if TOP not in modules:
        raise ReportError(f"no section for {TOP} in {path}")
    if hierarchy_total is None:
        raise ReportError(f"no design hierarchy total in {path}")
    if not modules[TOP]["children"]:
        raise ReportError(f"{TOP} lists no units in {path}")
    for name, entry in modules.items():
        if entry["cells"] is None:
            # A module of instances only prints no cell line
            if entry["types"]:
                raise ReportError(f"{name}: cell types without a cell count")
            entry["cells"] = 0
        listed = sum(entry["types"].values())
        if listed != entry["cells"]:
            raise ReportError(
                f"{name}: {entry['cells']} cells but {listed} listed by type")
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


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("stat", help="synthesis statistics report")
    args = parser.parse_args()

    try:
        modules, hierarchy_total = parse(args.stat)
        rows = []
        for child, count in sorted(modules[TOP]["children"].items()):
            if count != 1:
                raise ReportError(f"{child} is placed {count} times under {TOP}")
            rows.append((unit_name(child), rolled_up(modules, child)))
        rows.append(("top", list(local_figures(modules[TOP]))))
        total = rolled_up(modules, TOP)
    except ReportError as error:
        print(f"report: {error}", file=sys.stderr)
        return 1

    cells, flops, macros, macro_bytes = total
    if cells + macros != hierarchy_total:
        print(f"report: units add up to {cells + macros} cells, "
              f"the hierarchy total is {hierarchy_total}", file=sys.stderr)
        return 1
    unknown = [name for name, _ in rows if name not in BUDGETS]
    if unknown:
        print(f"report: no budget for {', '.join(unknown)}", file=sys.stderr)
        return 1
    order = list(BUDGETS)
    rows.sort(key=lambda row: order.index(row[0]))

    print(f"{'unit':<8} {'cells':>7} {'flops':>6} {'budget':>7}  status")
    for name, (unit_cells, unit_flops, _, _) in rows:
        budget = BUDGETS[name]
        status = "over" if unit_cells > budget else "ok"
        print(f"{name:<8} {unit_cells:>7} {unit_flops:>6} {budget:>7}  {status}")
    print(f"{'total':<8} {cells:>7} {flops:>6} {sum(BUDGETS.values()):>7}")
    print()

    cells_ok = cells < CELL_LIMIT
    bytes_ok = macro_bytes <= MACRO_BYTE_LIMIT
    print(f"standard cells {cells}, limit under {CELL_LIMIT}: "
          f"{'pass' if cells_ok else 'FAIL'}")
    print(f"SRAM macros {macros}, {macro_bytes} bytes, limit {MACRO_BYTE_LIMIT}: "
          f"{'pass' if bytes_ok else 'FAIL'}")
    return 0 if cells_ok and bytes_ok else 1


if __name__ == "__main__":
    sys.exit(main())
