#!/usr/bin/env python3
# ============================================================================
# report.py : line, branch and cover point figures of a coverage run
# ============================================================================

import argparse
import collections
import glob
import os
import re
import sys

ROOT = os.path.abspath(os.path.join(os.path.dirname(__file__), "..", ".."))
BRANCH_LINE_TYPES = {"if", "elsif", "else", "case"}


# ============================================================================
# Coverage data
# ============================================================================

def read_points(paths):
    """Sums the counts of every point over the data files, keyed by point."""
    points = collections.Counter()
    for path in paths:
        with open(path, errors="replace") as handle:
            for line in handle:
                if not line.startswith("C '"):
                    continue
                end = line.rindex("'")
                fields = dict(item.split("\x02", 1) for item in line[3:end].split("\x01") if "\x02" in item)
                count = int(line[end + 1:])
                name = os.path.relpath(os.path.realpath(os.path.join(ROOT, fields.get("f", ""))), ROOT)
                page = fields.get("page", "").split("/")[0]
                numbers = []
                for part in fields.get("S", fields.get("l", "0")).split(","):
                    first, _, last = part.partition("-")
                    numbers += range(int(first), int(last or first) + 1)
                key = (page, name, int(fields.get("l", 0)), int(fields.get("n", 0)), fields.get("o", ""),
                       tuple(numbers))
                points[key] += count
    return points


def rtl_file(name):
    return name.startswith("rtl/") and name.endswith(".sv")


# ============================================================================
# Exclusions
# ============================================================================

def read_exclusions(path):
    """Each entry is (file, first, last, reason); first = 0 takes the file."""
    entries = []
    with open(path) as handle:
        for number, line in enumerate(handle, 1):
            text = line.split("#", 1)[0].rstrip() if line.lstrip().startswith("#") else line.rstrip()
            if not text.strip():
                continue
            where, _, reason = text.partition(" ")
            if not reason.strip():
                sys.exit(f"{path}:{number}: exclusion without a reason")
            name, _, span = where.partition(":")
            first, _, last = span.partition("-")
            entries.append((name, int(first or 0), int(last or first or 0), reason.strip()))
    return entries


def sim_only_regions(name):
    """Line ranges between `ifndef SYNTHESIS and its `else or `endif."""
    regions = []
    stack = []
    with open(os.path.join(ROOT, name)) as handle:
        for number, line in enumerate(handle, 1):
            text = line.strip()
            if re.match(r"`ifn?def\b", text):
                stack.append(number if re.match(r"`ifndef\s+SYNTHESIS\b", text) else None)
            elif re.match(r"`(else|elsif)\b", text) and stack:
                if stack[-1] is not None:
                    regions.append((stack[-1], number))
                stack[-1] = None
            elif re.match(r"`endif\b", text) and stack:
                start = stack.pop()
                if start is not None:
                    regions.append((start, number))
    return regions


def excluded(name, first, last, entries, sim_only):
    for file, low, high, reason in entries:
        if file == name and (low == 0 or low <= first <= high):
            return reason
    for low, high in sim_only.get(name, ()):
        if low <= first <= high:
            return "simulation-only code between `ifndef SYNTHESIS and `endif"
    return None


# ============================================================================
# Figures
# ============================================================================

def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--data", required=True, help="folder of coverage data files")
    parser.add_argument("--exclusions", default=os.path.join(ROOT, "dv", "cov", "exclusions.txt"))
    parser.add_argument("--cover-points", default=os.path.join(ROOT, "dv", "cov"),
                        help="folder of the cover point modules")
    parser.add_argument("--limit", type=float, default=90.0)
    parser.add_argument("--uncovered", type=int, default=40, help="uncovered lines and branches to print")
    args = parser.parse_args()

    paths = sorted(glob.glob(os.path.join(args.data, "*.dat")))
    if not paths:
        print(f"coverage: no data files in {args.data}")
        return 1
    points = read_points(paths)
    entries = read_exclusions(args.exclusions)
    files = sorted({key[1] for key in points if rtl_file(key[1])})
    if not files:
        print("coverage: no RTL points in the data")
        return 1
    sim_only = {name: sim_only_regions(name) for name in files}

    lines = collections.defaultdict(int)
    branches = {}
    skipped = collections.Counter()
    for key, count in points.items():
        page, name, line, column, kind, numbers = key
        if not rtl_file(name) or page not in ("v_line", "v_branch"):
            continue
        reason = excluded(name, line, line, entries, sim_only)
        if reason:
            skipped[reason] += 1
            continue
        for number in numbers:
            lines[(name, number)] = max(lines[(name, number)], count)
        if page == "v_branch" or kind in BRANCH_LINE_TYPES:
            branches[(name, line, column, kind)] = count

    line_hit = sum(1 for count in lines.values() if count)
    branch_hit = sum(1 for count in branches.values() if count)
    line_pct = 100.0 * line_hit / max(1, len(lines))
    branch_pct = 100.0 * branch_hit / max(1, len(branches))

    # cover points: every labelled cover in dv/cov, hit in any build or bench
    declared = {}
    for path in sorted(glob.glob(os.path.join(args.cover_points, "*.sv"))):
        with open(path) as handle:
            for match in re.finditer(r"^\s*(c_\w+)\s*:\s*cover\s+property", handle.read(), re.M):
                declared[match.group(1)] = os.path.relpath(path, ROOT)
    hits = collections.Counter()
    for key, count in points.items():
        if key[0] == "v_user":
            hits[key[4]] += count
    unhit = [name for name in declared if hits[name] == 0]
    missing = [name for name in declared if name not in hits]

    # per file
    per_file = collections.defaultdict(lambda: [0, 0, 0, 0])
    for (name, _), count in lines.items():
        per_file[name][0] += 1
        per_file[name][1] += bool(count)
    for (name, *_), count in branches.items():
        per_file[name][2] += 1
        per_file[name][3] += bool(count)

    print(f"Coverage of the RTL over {len(paths)} data files")
    print()
    print(f"  {'file':<32} {'lines':>13} {'branches':>13}")
    for name in sorted(per_file, key=lambda n: per_file[n][1] / max(1, per_file[n][0])):
        total, hit, btotal, bhit = per_file[name]
        print(f"  {name[4:]:<32} {hit:5}/{total:<5} {100.0 * hit / max(1, total):5.1f} %"
              f" {bhit:5}/{btotal:<5} {100.0 * bhit / max(1, btotal):5.1f} %")
    print()
    print("Excluded points")
    for reason, count in sorted(skipped.items()):
        print(f"  {count:5}  {reason}")
    print()
    print(f"Uncovered branches (first {args.uncovered})")
    for (name, line, column, kind), count in sorted(branches.items())[: 10**9]:
        if not count and args.uncovered > 0:
            print(f"  {name}:{line}:{column} {kind}")
            args.uncovered -= 1
    print()
    print(f"Cover points: {len(declared) - len(unhit)} of {len(declared)} hit")
    for name in unhit:
        note = " (no data, the point is not built)" if name in missing else ""
        print(f"  unhit {name} in {declared[name]}{note}")
    print()
    print(f"line coverage   {line_pct:5.1f} % ({line_hit} of {len(lines)} lines)")
    print(f"branch coverage {branch_pct:5.1f} % ({branch_hit} of {len(branches)} branches)")

    failed = line_pct < args.limit or branch_pct < args.limit or unhit
    print(f"coverage {'FAIL' if failed else 'PASS'} (limit {args.limit:.0f} % and every cover point hit)")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
