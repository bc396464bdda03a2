#!/usr/bin/env python3
"""Line, branch and cover-point figures from merged Verilator coverage data."""

import argparse
import collections
import re
import sys
from pathlib import Path

LIMIT = 90.0
COVER_FILE = "rtl/chk/gw_cover.sv"
KINDS = {"all", "function", "none", "block", "case", "if", "else", "elsif", "cond_then", "cond_else"}


def read_points(path):
    """Points merged over the hierarchy, keyed by file, line, column, type and kind."""
    points = collections.Counter()
    spans = {}
    for number, text in enumerate(Path(path).read_text().splitlines(), 1):
        if text.startswith("#") and number == 1:
            continue
        match = re.fullmatch(r"C '(.*)' (\d+)", text)
        if not match:
            sys.exit(f"{path}:{number}: cannot parse coverage line")
        fields = dict(item.split("\x02", 1) for item in match.group(1).split("\x01")[1:])
        key = (fields["f"], int(fields["l"]), fields.get("n", ""), fields["t"], fields.get("o", ""))
        points[key] += int(match.group(2))
        spans[key] = fields.get("S", "")
    return points, spans


def span_lines(line, span):
    """Lines a point stands for: its own line and its span, as the lcov export counts them."""
    lines = {line}
    for part in filter(None, span.split(",")):
        first, _, last = part.partition("-")
        lines.update(range(int(first), int(last or first) + 1))
    return lines


def read_exclusions(path, files):
    exclusions = []
    errors = []
    for number, text in enumerate(Path(path).read_text().splitlines(), 1):
        if not text.strip() or text.lstrip().startswith("#"):
            continue
        fields = [field.strip() for field in text.split("|")]
        where = f"{path}:{number}"
        if len(fields) != 4 or not all(fields):
            errors.append(f"{where}: expected file | kind | source text | reason")
            continue
        name, kind, source, reason = fields
        if name not in files:
            errors.append(f"{where}: {name} is not a measured RTL file")
            continue
        if kind not in KINDS:
            errors.append(f"{where}: unknown kind {kind}")
            continue
        lines = Path(name).read_text().splitlines()
        if len(source) > 1 and source.startswith("/") and source.endswith("/"):
            pattern = re.compile(source[1:-1])
            found = [i for i, line in enumerate(lines, 1) if pattern.search(line)]
            if not found:
                errors.append(f"{where}: {source} matches no line of {name}")
        else:
            found = [i for i, line in enumerate(lines, 1) if source in line]
            if len(found) != 1:
                errors.append(f"{where}: '{source}' matches {len(found)} lines of {name}, not one")
                found = []
        if kind == "none":
            exclusions.extend((where, name, line, kind, reason) for line in found)
        elif kind == "function":
            # Every line from the function header to its endfunction
            for first in found:
                last = next((i for i in range(first, len(lines) + 1)
                             if re.match(r"\s*endfunction\b", lines[i - 1])), None)
                if last is None:
                    errors.append(f"{where}: no endfunction after {name}:{first}")
                    continue
                exclusions.extend((where, name, line, "all", reason) for line in range(first, last + 1))
        else:
            exclusions.extend((where, name, line, kind, reason) for line in found)
    return exclusions, errors


def percent(hit, total):
    return 100.0 * hit / total if total else 100.0


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--data", required=True)
    parser.add_argument("--files", required=True, help="file list of the RTL")
    parser.add_argument("--exclusions", required=True)
    parser.add_argument("--uncovered", required=True)
    args = parser.parse_args()

    listed = Path(args.files).read_text().split()
    files = [name for name in listed if re.fullmatch(r"rtl/(ram/)?[^/]+\.sv", name)]
    points, spans = read_points(args.data)
    exclusions, errors = read_exclusions(args.exclusions, files)

    # Exclusions. A file named with kind none must have no point at all.
    pointless = {}
    for where, name, _, kind, _ in exclusions:
        if kind == "none":
            pointless[name] = where
    measured = {key[0] for key in points if key[3] in ("line", "branch")}
    for name, where in pointless.items():
        if name in measured:
            errors.append(f"{where}: {name} has coverage points, so the entry is stale")
    excluded = set()
    matched_entries = set(pointless.values())
    for where, name, line, kind, _ in exclusions:
        if kind == "none":
            continue
        matched = {key for key in points
                   if key[0] == name and key[1] == line and key[3] in ("line", "branch")
                   and kind in ("all", key[4])}
        if matched:
            matched_entries.add(where)
        excluded |= matched
    for where in sorted({exclusion[0] for exclusion in exclusions} - matched_entries):
        errors.append(f"{where}: the entry excludes no coverage point")
    entries = len({exclusion[0] for exclusion in exclusions})

    # Lines and branches per file
    print(f"{'file':28} {'lines':>18} {'branches':>18}")
    rows = []
    uncovered = []
    total = collections.Counter()
    for name in files:
        source = Path(name).read_text().splitlines()
        line_count = {}
        branches = []
        for key, count in points.items():
            if key[0] != name or key[3] not in ("line", "branch") or key in excluded:
                continue
            for line in span_lines(key[1], spans[key]):
                line_count[line] = max(line_count.get(line, 0), count)
            if key[3] == "branch":
                branches.append((key, count))
            if count == 0:
                text = source[key[1] - 1].strip() if key[1] <= len(source) else ""
                uncovered.append(f"{name}:{key[1]}: {key[3]} {key[4]}: {text}")
        if not line_count:
            print(f"{name:28} no coverage points")
            if name not in pointless:
                errors.append(f"{name} has no coverage points, so nothing of it was measured")
            continue
        lines_hit = sum(1 for count in line_count.values() if count)
        branches_hit = sum(1 for _, count in branches if count)
        rows.append((name, lines_hit, len(line_count), branches_hit, len(branches)))
        total.update(lines_hit=lines_hit, lines=len(line_count),
                     branches_hit=branches_hit, branches=len(branches))

    if not rows:
        errors.append("no coverage points in the RTL files")

    below = []
    for name, lines_hit, lines, branches_hit, branches in rows:
        line_pct = percent(lines_hit, lines)
        branch_pct = percent(branches_hit, branches)
        print(f"{name:28} {lines_hit:5}/{lines:<5} {line_pct:5.1f}% {branches_hit:5}/{branches:<5} "
              f"{branch_pct:5.1f}%")
        if line_pct < LIMIT or branch_pct < LIMIT:
            below.append(name)
    line_total = percent(total["lines_hit"], total["lines"])
    branch_total = percent(total["branches_hit"], total["branches"])
    print(f"{'total':28} {total['lines_hit']:5}/{total['lines']:<5} {line_total:5.1f}% "
          f"{total['branches_hit']:5}/{total['branches']:<5} {branch_total:5.1f}%")
    print(f"{len(excluded)} points excluded by {entries} entries of {args.exclusions}")
    if below:
        print("files below 90%: " + " ".join(below))
    Path(args.uncovered).write_text("".join(line + "\n" for line in sorted(uncovered)))
    print(f"{len(uncovered)} uncovered points listed in {args.uncovered}")

    # Cover points
    declared = re.findall(r"^\s*(cp_\w+)\s*:", Path(COVER_FILE).read_text(), re.MULTILINE)
    hits = collections.Counter()
    for key, count in points.items():
        if key[0] == COVER_FILE and key[3] == "user":
            hits[key[4]] += count
    print(f"\n{'cover point':48} {'hits':>9}")
    missed = []
    for label in declared:
        if label not in hits:
            errors.append(f"cover point {label} is missing from the data")
        elif hits[label] == 0:
            missed.append(label)
        print(f"{label:48} {hits.get(label, 0):>9}")

    # Verdict
    if line_total < LIMIT:
        errors.append(f"line coverage {line_total:.1f}% is below {LIMIT:.0f}%")
    if branch_total < LIMIT:
        errors.append(f"branch coverage {branch_total:.1f}% is below {LIMIT:.0f}%")
    if missed:
        errors.append("cover points never hit: " + " ".join(missed))
    for error in errors:
        print("FAIL " + error)
    print(f"coverage: lines {line_total:.1f}%, branches {branch_total:.1f}%, "
          f"{len(declared) - len(missed)} of {len(declared)} cover points hit")
    return 1 if errors else 0


if __name__ == "__main__":
    sys.exit(main())
