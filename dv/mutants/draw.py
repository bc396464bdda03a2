#!/usr/bin/env python3
"""Draw one-line RTL mutants into dv/mutants/mutants.tsv, appending only."""

import argparse
import hashlib
import os
import re
import subprocess
import sys
import tempfile

HEADER = (
    "# Deliberate test bugs. Each row is applied to a copy of the tree by"
    " dv/mutants/run.sh and never to the product.\n"
)

# Test that must catch a fault in each file
TEST_OF = {
    "gw_decomp": "decomp_rows",
    "gw_desc": "desc_random",
    "gw_desc_check": "desc_random",
    "gw_desc_fetch": "desc_random",
    "gw_desc_run": "desc_random",
    "gw_fenc": "fenc_cells",
    "gw_fenc_lane": "fenc_cells",
    "gw_fenc_redc": "fenc_redc",
    "gw_keccak": "keccak_batches",
    "gw_keccak_path": "keccak_batches",
    "gw_keccak_seq": "keccak_batches",
    "gw_mult": "mult_counts",
    "gw_mult_bank": "mult_counts",
    "gw_pad": "pad_blocks",
    "gw_rdma": "rdma_sweep",
    "gw_rdma_align": "rdma_sweep",
    "gw_rdma_req": "rdma_sweep",
    "gw_regs": "desc_regs",
    "gw_result": "core_rows",
    "gw_round": "core_rows",
    "gw_sched": "core_rows",
    "gw_skid": "wdma_bursts",
    "gw_tile": "tile_transpose",
    "gw_tile_bank": "tile_transpose",
    "gw_tile_col": "tile_transpose",
    "gw_wdma": "wdma_bursts",
    "gw_wdma_cut": "wdma_bursts",
}

COLUMNS = ["id", "file", "line", "class", "operator", "old", "new", "test"]

DECL = re.compile(
    r"^(logic|wire|reg|bit|int|integer|genvar|localparam|parameter|typedef|input|output|"
    r"inout|import|module|endmodule|function|endfunction|task|endtask|always_ff|always_comb|"
    r"always|initial|for|generate|endgenerate|case|unique|priority|endcase|begin|end|else)\b"
)
USER_DECL = re.compile(r"^[A-Za-z_][\w:]*(\s*\[[^\]]*\])*\s+[A-Za-z_]\w*(\s*\[[^\]]*\])*\s*[,;=]")
LABEL = re.compile(r"^((?:[\w']+\s*,\s*)*[\w']+\s*:)(?!:)\s*")
NBA = re.compile(r"^[A-Za-z_][\w.]*(\s*\[[^\]]*\])*\s*<=\s")
ASSIGN = re.compile(r"^(?:assign\s+)?([A-Za-z_][\w.]*)(?:\s*\[[^\]]*\])*\s*(?:<=|=)(?!=)")
CONDITION = re.compile(r"^(?:end\s+)?(?:else\s+)?(?:if|case|unique\s+case)\s*\(")
CONTROL_NAME = re.compile(
    r"state|valid|ready|stop|busy|done|last|first|count|cnt|ptr|head|tail|pend|outstand|credit|"
    r"full|empty|start|fire|err|abort|flush|grant|eligib|issue|take|taken|pop|push|load|emit|"
    r"release|need|can_|idle|active|owed|reserv|kick|wait|hold|_pos|enable|_en\b|kill|busy|"
    r"commit|drain|select|arm|phase|step|round_index|cycle|halt|starved|requested|commanded",
    re.IGNORECASE,
)
ONE_BIT = re.compile(
    r"^\s*(?:(?:input|output)\s+)?(logic|bit|\w+_e)\s+([A-Za-z_]\w*(\s*,\s*[A-Za-z_]\w*)*)\s*[;,]?\s*$")
SIZED = re.compile(r"\b(\d+)'([dh])([0-9a-fA-F_]+)\b")


def is_control(target, flags):
    """Control: a one-bit flag, a state, a handshake or a counter of control."""
    base = target.split(".")[-1]
    return target in flags or bool(CONTROL_NAME.search(base))


def code_part(line):
    return line.split("//", 1)[0].rstrip()


def depth_map(text):
    """Bracket and brace depth before each character."""
    depth = []
    square = brace = 0
    for ch in text:
        depth.append((square, brace))
        if ch == "[":
            square += 1
        elif ch == "]":
            square -= 1
        elif ch == "{":
            brace += 1
        elif ch == "}":
            brace -= 1
    return depth


def match_paren(text, start):
    level = 0
    for i in range(start, len(text)):
        if text[i] == "(":
            level += 1
        elif text[i] == ")":
            level -= 1
            if level == 0:
                return i
    return -1


def op_negate(head, body):
    m = re.match(r"((?:end\s+)?(?:else\s+)?if\s*)\(", body)
    if m:
        close = match_paren(body, m.end() - 1)
        if close < 0:
            return None
        cond = body[m.end():close]
        return body[:m.end()] + "!(" + cond + ")" + body[close:]
    q = body.find(" ? ")
    if q < 0:
        return None
    floor = re.match(r"(return\s+)?", body).end()
    target = NBA.match(body) or ASSIGN.match(body)
    if target:
        floor = target.end()
    # Walk back from ? to the start of the condition
    level = 0
    i = q - 1
    while i >= floor:
        ch = body[i]
        if ch in ")]}":
            level += 1
        elif ch in "([{":
            if level == 0:
                break
            level -= 1
        elif level == 0 and ch in ",;:":
            break
        elif level == 0 and ch == "=" and body[i - 1:i] not in ("=", "!", "<", ">") \
                and body[i + 1:i + 2] != "=":
            break
        i -= 1
    start = i + 1
    cond = body[start:q].strip()
    if not cond:
        return None
    lead = body[start:q][: len(body[start:q]) - len(body[start:q].lstrip())]
    if cond.startswith("(") and match_paren(cond, 0) == len(cond) - 1:
        return body[:start] + lead + "!" + cond + body[q:]
    return body[:start] + lead + "!(" + cond + ")" + body[q:]


def replace_first(body, pattern, swap, skip=0):
    for m in re.finditer(pattern, body):
        if m.start() < skip:
            continue
        return body[: m.start()] + swap(m.group(0)) + body[m.end():]
    return None


def op_and_or(head, body):
    return replace_first(body, r"&&|\|\|", lambda s: "||" if s == "&&" else "&&")


def op_eq_ne(head, body):
    return replace_first(body, r"(?<![=!<>])(==|!=)(?!=)", lambda s: "!=" if s == "==" else "==")


def op_lt_le(head, body):
    skip = 0
    m = NBA.match(body)
    if m:
        skip = m.end()
    table = {"<": "<=", "<=": "<", ">": ">=", ">=": ">"}
    return replace_first(body, r"(?<![<>=!-])(<=|>=|<|>)(?![<>=])", lambda s: table[s], skip)


def op_add_sub(head, body):
    depth = depth_map(body)
    for m in re.finditer(r"(?<![+\-:'])\s([+-])\s(?![:=])", body):
        pos = m.start(1)
        if depth[pos][0] > 0:
            continue
        left = re.search(r"([\w.'\])]+)\s*$", body[:pos])
        right = re.match(r"\s*([\w.'(]+)", body[pos + 1:])
        constant = re.compile(r"^(\d|[A-Z]|\d+'|\()")
        if left and right and constant.match(left.group(1)) and constant.match(right.group(1)):
            continue
        return body[:pos] + ("-" if m.group(1) == "+" else "+") + body[pos + 1:]
    return None


def op_constant(head, body):
    table = {"1'b1": "1'b0", "1'b0": "1'b1", "'1": "'0", "'0": "'1"}
    return replace_first(body, r"1'b[01]|(?<![\w'])'[01](?!\w)", lambda s: table[s])


def op_drop_invert(head, body):
    return replace_first(body, r"~(?!\^)", lambda s: "")


def op_off_by_one(head, body):
    depth = depth_map(body)
    for m in SIZED.finditer(body):
        if depth[m.start()][0] > 0:
            continue
        width, base, digits = int(m.group(1)), m.group(2), m.group(3).replace("_", "")
        if width < 2:
            continue
        value = int(digits, 16 if base == "h" else 10)
        value = value + 1 if value + 1 < (1 << width) else value - 1
        text = f"{width}'{base}{value:x}" if base == "h" else f"{width}'d{value}"
        return body[: m.start()] + text + body[m.end():]
    return None


def op_swap_concat(head, body):
    for m in re.finditer(r"\{", body):
        close = body.find("}", m.start())
        inner = body[m.start() + 1:close]
        if close < 0 or "{" in inner:
            continue
        parts = [p.strip() for p in inner.split(",")]
        if len(parts) != 2 or not all(parts) or parts[0] == parts[1]:
            continue
        return body[: m.start() + 1] + parts[1] + ", " + parts[0] + body[close:]
    return None


OPERATORS = [
    ("negate-condition", op_negate),
    ("and-or", op_and_or),
    ("eq-ne", op_eq_ne),
    ("lt-le", op_lt_le),
    ("add-sub", op_add_sub),
    ("constant", op_constant),
    ("drop-invert", op_drop_invert),
    ("off-by-one", op_off_by_one),
    ("swap-concat", op_swap_concat),
]


def candidates(tree):
    """Yield (unit file, line number, class, operator, old, new)."""
    rtl = os.path.join(tree, "rtl")
    for name in sorted(os.listdir(rtl)):
        stem = name[:-3]
        if not (name.startswith("gw_") and name.endswith(".sv")) or stem in ("gw_pkg", "gw_top"):
            continue
        with open(os.path.join(rtl, name)) as handle:
            lines = handle.read().split("\n")
        flags = set()
        for raw in lines:
            declared = ONE_BIT.match(code_part(raw))
            if declared:
                flags.update(re.findall(r"[A-Za-z_]\w*", declared.group(2)))
        in_header = in_typedef = in_instance = False
        owner_control = False
        for number, raw in enumerate(lines, 1):
            text = code_part(raw).strip()
            if not text:
                continue
            if text.startswith("module"):
                in_header = True
            if in_header:
                in_header = not text.endswith(");")
                continue
            if text.startswith("typedef"):
                in_typedef = not text.endswith(";")
                continue
            if in_typedef:
                in_typedef = not text.startswith("}")
                continue
            if re.match(r"^\w+(\s*#\s*\(.*)?\s+u_\w+\s*\(", text) or re.match(r"^\w+\s*#\s*\($", text):
                in_instance = True
            if in_instance:
                in_instance = not text.endswith(");")
                continue
            if text.startswith(".") or "\t" in raw:
                continue
            label = LABEL.match(text)
            head = label.group(0) if label and not text.startswith("default") else ""
            if text.startswith("default"):
                head = re.match(r"default\s*:\s*", text).group(0) if ":" in text else ""
            body = text[len(head):]
            if CONDITION.match(body):
                owner_control = True
            elif body.startswith("return"):
                owner_control = False
            else:
                target = ASSIGN.match(body)
                if target:
                    owner_control = is_control(target.group(1), flags)
            if re.match(r"^(begin|end|endcase|else)\b[\w\s:]*$", body) or DECL.match(body) \
                    and not CONDITION.match(body) and not body.startswith("end"):
                continue
            if USER_DECL.match(body) and not ASSIGN.match(body) and "<=" not in body:
                continue
            code = code_part(raw)
            for operator, function in OPERATORS:
                new_body = function(head, body)
                if new_body is not None and new_body != body:
                    old = code.strip()
                    new = (head + new_body).strip()
                    yield name, number, "control" if owner_control else "data", operator, old, new
                    break


def changed_lines(tree, since):
    """Lines of each rtl/ file added or changed since the revision since."""
    diff = subprocess.run(["git", "-C", tree, "diff", "-U0", since, "--", "rtl"],
                          capture_output=True, text=True, check=True).stdout
    lines = {}
    name = None
    for text in diff.split("\n"):
        if text.startswith("+++ "):
            name = os.path.basename(text[4:]) if text[4:] != "/dev/null" else None
        elif text.startswith("@@") and name:
            added = re.search(r"\+(\d+)(?:,(\d+))?", text)
            start, count = int(added.group(1)), int(added.group(2) or 1)
            lines.setdefault(name, set()).update(range(start, start + count))
    return lines


def unit_of(name):
    stem = name[:-3]
    for unit in ("desc", "rdma", "fenc", "keccak", "mult", "wdma", "tile"):
        if stem.startswith("gw_" + unit):
            return unit
    return "wdma" if stem == "gw_skid" else stem[3:]


def seeded_stream(seed, path):
    with open(path, "wb") as handle:
        for block in range(1 << 12):
            handle.write(hashlib.sha256(f"{seed}:{block}".encode()).digest())


def shuffle(items, stream):
    if not items:
        return []
    result = subprocess.run(
        ["shuf", f"--random-source={stream}"],
        input="\n".join(items) + "\n",
        capture_output=True,
        text=True,
        check=True,
    )
    return result.stdout.split("\n")[:-1]


def quotas(counts, total):
    """Largest-remainder split of total in proportion to counts."""
    whole = sum(counts.values())
    if whole == 0:
        return {unit: 0 for unit in counts}
    exact = {unit: total * count / whole for unit, count in counts.items()}
    share = {unit: int(value) for unit, value in exact.items()}
    order = sorted(counts, key=lambda unit: (share[unit] - exact[unit], unit))
    for unit in order[: total - sum(share.values())]:
        share[unit] += 1
    return share


def main():
    parser = argparse.ArgumentParser(description=__doc__.split("\n")[0])
    parser.add_argument("--tree", default=".", help="tree to read rtl/ from")
    parser.add_argument("--table", default="dv/mutants/mutants.tsv")
    parser.add_argument("--seed", default="glasswort-mutants-1")
    parser.add_argument("--control", type=int, default=15)
    parser.add_argument("--data", type=int, default=15)
    parser.add_argument("--add", action="store_true", help="append a further draw")
    parser.add_argument("--unit", help="draw only from this unit (for example decomp)")
    parser.add_argument("--list", action="store_true", help="print every candidate and stop")
    parser.add_argument("--since", help="draw only from lines added or changed since this revision")
    parser.add_argument("--test", help="test that catches every fault of this draw")
    parser.add_argument("--test-map", default="",
                        help="file=test pairs, comma separated, that override the usual test of a file")
    args = parser.parse_args()

    pool = list(candidates(args.tree))
    if args.since:
        changed = changed_lines(args.tree, args.since)
        pool = [row for row in pool if row[1] in changed.get(row[0], ())]
    if args.list:
        for row in pool:
            print("\t".join(str(field) for field in row))
        return 0

    rows = []
    if os.path.exists(args.table):
        if not args.add:
            print(f"{args.table} exists; later draws only append (--add)", file=sys.stderr)
            return 1
        with open(args.table) as handle:
            rows = [line.rstrip("\n").split("\t") for line in handle
                    if line.strip() and not line.startswith("#")][1:]
    drawn = {(row[1], row[2]) for row in rows}
    pool = [row for row in pool if (f"rtl/{row[0]}", str(row[1])) not in drawn
            and args.unit in (None, unit_of(row[0]))]

    picked = []
    with tempfile.TemporaryDirectory() as scratch:
        stream = os.path.join(scratch, "stream")
        for kind, total in (("control", args.control), ("data", args.data)):
            counts = {}
            for row in pool:
                if row[2] == kind:
                    counts[unit_of(row[0])] = counts.get(unit_of(row[0]), 0) + 1
            for unit, share in sorted(quotas(counts, total).items()):
                seeded_stream(f"{args.seed}:{len(rows)}:{kind}:{unit}", stream)
                keys = [f"{row[0]}:{row[1]}" for row in pool
                        if row[2] == kind and unit_of(row[0]) == unit]
                picked += shuffle(keys, stream)[:share]

    index = {f"{row[0]}:{row[1]}": row for row in pool}
    test_map = dict(pair.split("=") for pair in args.test_map.split(",") if pair)
    new_rows = []
    # Ids are never reused, also after rows whose lines are gone have left
    first_id = max((int(row[0][1:]) for row in rows), default=0) + 1
    for number, key in enumerate(sorted(picked, key=lambda k: (k.split(":")[0], int(k.split(":")[1]))),
                                 first_id):
        name, line, kind, operator, old, new = index[key]
        new_rows.append([f"m{number:02d}", f"rtl/{name}", str(line), kind, operator, old, new,
                         args.test or test_map.get(name[:-3]) or TEST_OF[name[:-3]]])

    fresh = not os.path.exists(args.table)
    with open(args.table, "a") as handle:
        if fresh:
            handle.write(HEADER)
            handle.write(f"# Lines drawn by dv/mutants/draw.py with shuf --random-source on a"
                         f" SHA-256 counter stream of '{args.seed}:<rows before the draw>:<class>:<unit>'.\n")
            handle.write("\t".join(COLUMNS) + "\n")
        elif new_rows:
            unit = f" --unit {args.unit}" if args.unit else ""
            unit += f" --since {args.since}" if args.since else ""
            unit += f" --test {args.test}" if args.test else ""
            unit += f" --test-map {args.test_map}" if args.test_map else ""
            handle.write(f"# {new_rows[0][0]} to {new_rows[-1][0]}: draw.py --add --seed {args.seed}{unit}"
                         f" --control {args.control} --data {args.data}, {len(rows)} rows before the draw\n")
        for row in new_rows:
            handle.write("\t".join(row) + "\n")
    print(f"{len(new_rows)} rows added to {args.table}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
