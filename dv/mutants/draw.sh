#!/usr/bin/env bash
# ============================================================================
# draw.sh : draws mutants of one unit into mutants.tsv
# ============================================================================
#
# Usage: draw.sh UNIT COUNT [RTL_ROOT] [TABLE]
#   UNIT      unit folder under rtl/ (thp, rx, canc, timing, regs), or any
#             unit name when UNIT_FILES lists its files (relative to RTL_ROOT)
#   COUNT     number of rows to append
#   TARGET    environment: target written into each row (default test-UNIT);
#             the test that catches a row may be edited before any run
#   RTL_ROOT  folder holding the unit folders (default: rtl/ of this repository)
#   TABLE     table to append to (default: dv/mutants/mutants.tsv)
#
# Lines are drawn with shuf and no seed, half from control logic and half
# from the data path. File names in the table are relative to the folder
# above RTL_ROOT.

set -euo pipefail

here="$(cd "$(dirname "${BASH_SOURCE[0]}")" && pwd)"
repo="$(cd "$here/../.." && pwd)"

unit="${1:?unit name}"
count="${2:?mutant count}"
rtl_root="$(cd "${3:-$repo/rtl}" && pwd)"
table="${4:-$here/mutants.tsv}"
base="$(dirname "$rtl_root")"

shopt -s nullglob
if [ -n "${UNIT_FILES:-}" ]; then
  files=()
  for name in $UNIT_FILES; do files+=("$rtl_root/$name"); done
else
  files=("$rtl_root/$unit"/*.sv)
fi
if [ ${#files[@]} -eq 0 ]; then
  echo "draw.sh: no .sv files under $rtl_root/$unit" >&2
  exit 1
fi

work="$(mktemp -d)"
trap 'rm -rf "$work"' EXIT

# candidate lines: file<TAB>line<TAB>text, logic only
for file in "${files[@]}"; do
  rel="${file#"$base"/}"
  awk -v rel="$rel" '
    /\t/ { next }
    /^[[:space:]]*$/ { next }
    /^[[:space:]]*(\/\/|\/\*|\*)/ { next }
    /^[[:space:]]*(`|module|endmodule|import|package|endpackage|input|output|inout|parameter|localparam [a-z_ ]*[A-Za-z_]+;|typedef|function|endfunction|task|endtask|generate|endgenerate|genvar)/ { next }
    /^[[:space:]]*(end|begin|else|endcase|default:|\)|\);|end else begin|end : [A-Za-z_]+)[[:space:]]*$/ { next }
    /^[[:space:]]*logic[^=]*;[[:space:]]*(\/\/.*)?$/ { next }
    /(assert|DK_ASSERT|DK_COVER|\$error|\$display|rst_n)/ { next }
    { text = $0; sub(/^[[:space:]]+/, "", text); sub(/[[:space:]]+$/, "", text); print rel "\t" FNR "\t" text }
  ' "$file"
done > "$work/all"

grep -P '\t.*(\bif\b|\bcase\b|state|valid|ready|enable|\?)' "$work/all" | shuf > "$work/control" || true
grep -vP '\t.*(\bif\b|\bcase\b|state|valid|ready|enable|\?)' "$work/all" | shuf > "$work/data" || true

python3 - "$work/control" "$work/data" "$count" "$table" "$unit" "${TARGET:-test-$unit}" <<'PY'
import os
import random
import re
import sys

control_path, data_path, count, table, unit, target = sys.argv[1:3] + [int(sys.argv[3])] + sys.argv[4:7]
pick = random.SystemRandom()


def split_code(text):
    """Code part and trailing comment."""
    index = text.find("//")
    return (text, "") if index < 0 else (text[:index], text[index:])


def occurrences(pattern, code):
    return [m for m in re.finditer(pattern, code)]


def replace_at(code, match, new):
    return code[: match.start()] + new + code[match.end():]


def op_plus_minus(code):
    found = occurrences(r"(?<=\s)[+-](?=\s)", code)
    return [replace_at(code, m, "-" if m.group(0) == "+" else "+") for m in found]


def op_comparison(code):
    swap = {"==": "!=", "!=": "==", "<": ">=", ">=": "<", ">": "<=", "<=": ">"}
    out = []
    depth = 0
    i = 0
    while i < len(code):
        ch = code[i]
        if ch == "(":
            depth += 1
        elif ch == ")":
            depth -= 1
        for op in ("==", "!=", ">=", "<=", "<", ">"):
            if code.startswith(op, i):
                before = code[i - 1] if i > 0 else " "
                after = code[i + len(op)] if i + len(op) < len(code) else " "
                if before in "<>=!" or after in "<>=":
                    break
                # a bare <= outside parentheses is an assignment
                if op == "<=" and depth == 0:
                    break
                if before != " " or after != " ":
                    break
                out.append(code[:i] + swap[op] + code[i + len(op):])
                break
        i += 1
    return out


def op_invert(code):
    out = []
    m = re.search(r"\bif\s*\(", code)
    if m:
        start = m.end()
        depth = 1
        i = start
        while i < len(code) and depth:
            depth += {"(": 1, ")": -1}.get(code[i], 0)
            i += 1
        if depth == 0:
            out.append(code[:start] + "!(" + code[start:i - 1] + ")" + code[i - 1:])
    m = re.search(r"(=|<=|return)\s*(\(?[^?;=]+?\)?)\s*\?", code)
    if m:
        cond = m.group(2)
        out.append(code[: m.start(2)] + "!(" + cond + ")" + code[m.end(2):])
    return out


def op_constant(code):
    out = []
    for m in re.finditer(r"(\d+)'([sS]?)([dDhHbB])([0-9a-fA-F_]+)|(?<![\w'.])(\d+)(?![\w'.])", code):
        if m.group(1):
            width, signed, radix, digits = int(m.group(1)), m.group(2), m.group(3).lower(), m.group(4).replace("_", "")
            base = {"d": 10, "h": 16, "b": 2}[radix]
            try:
                value = int(digits, base)
            except ValueError:
                continue
            new = value + 1 if value + 1 < (1 << width) else value - 1
            text = {"d": str(new), "h": format(new, "x"), "b": format(new, "b")}[radix]
            out.append(replace_at(code, m, f"{width}'{signed}{m.group(3)}{text}"))
        else:
            value = int(m.group(5))
            out.append(replace_at(code, m, str(value + 1 if value == 0 else value - 1)))
    return out


def op_and_or(code):
    out = []
    for m in re.finditer(r"&&|\|\||(?<![&|])[&|](?![&|=])", code):
        new = {"&&": "||", "||": "&&", "&": "|", "|": "&"}[m.group(0)]
        out.append(replace_at(code, m, new))
    return out


def op_drop_term(code):
    term = r"(?:[A-Za-z_][\w.]*(?:\[[^\]]*\])*|\d+(?:'[sS]?[dhbDHB][0-9a-fA-F_]+)?)"
    return [replace_at(code, m, "") for m in re.finditer(r"\s[+\-|&^]\s" + term, code)]


def op_shift(code):
    out = []
    for m in re.finditer(r"(<<<|>>>|<<|>>)\s*(\d+)", code):
        value = int(m.group(2))
        out.append(code[: m.start(2)] + str(value + 1 if value == 0 else value - 1) + code[m.end(2):])
    return out


OPERATORS = [
    ("swap +/-", op_plus_minus),
    ("flip comparison", op_comparison),
    ("invert condition", op_invert),
    ("constant by one", op_constant),
    ("swap &/|", op_and_or),
    ("drop term", op_drop_term),
    ("shift amount", op_shift),
]


def mutate(text):
    code, comment = split_code(text)
    ops = OPERATORS[:]
    pick.shuffle(ops)
    for name, op in ops:
        variants = [v for v in op(code) if v.strip() != code.strip()]
        if variants:
            return name, (pick.choice(variants).rstrip() + (" " + comment if comment else "")).strip()
    return None, None


def rows_from(path, wanted, taken):
    rows = []
    with open(path) as handle:
        for line in handle:
            if len(rows) >= wanted:
                break
            parts = line.rstrip("\n").split("\t")
            if len(parts) != 3 or (parts[0], parts[1]) in taken:
                continue
            name, new = mutate(parts[2])
            if new is None:
                continue
            taken.add((parts[0], parts[1]))
            rows.append((parts[0], parts[1], parts[2], new))
    return rows


taken = set()
want_control = (count + 1) // 2
rows = rows_from(control_path, want_control, taken)
rows += rows_from(data_path, count - len(rows), taken)
if len(rows) < count:
    rows += rows_from(control_path, count - len(rows), taken)

header = "# Generated by draw.sh. Every row is a deliberate test bug, applied by run.sh to a copy of rtl/ only, never to the design.\n"
columns = "id\tfile\tline\told\tnew\ttarget\n"
last_id = 0
if os.path.exists(table):
    with open(table) as handle:
        for line in handle:
            match = re.match(rf"^{re.escape(unit)}-(\d+)\t", line)
            if match:
                last_id = max(last_id, int(match.group(1)))
else:
    with open(table, "w") as handle:
        handle.write(header + columns)

with open(table, "a") as handle:
    for file, line, old, new in rows:
        last_id += 1
        handle.write(f"{unit}-{last_id:03d}\t{file}\t{line}\t{old}\t{new}\t{target}\n")
print(f"draw.sh: {len(rows)} rows appended to {table}")
if len(rows) < count:
    sys.exit(f"draw.sh: only {len(rows)} of {count} lines could be mutated")
PY
