#!/usr/bin/env python3
import argparse
import collections
import sys

parser = argparse.ArgumentParser()
parser.add_argument("data", help="coverage data merged by verilator_coverage --write")
parser.add_argument("--root", default="rtl/")
parser.add_argument("--exclude", action="append", default=[], help="path prefix left out of the figures")
parser.add_argument("--files", action="append", default=[], help="file list (.f) of the design, to name the files with no coverage point")
parser.add_argument("--target", type=float, default=90.0)
parser.add_argument("--uncovered", metavar="FILE", help="write the lines and branches not hit to FILE, least covered file first")
args = parser.parse_args()

# READ COVERAGE POINTS
# Each build names its own copy of a module, so a point comes once per build and is
# keyed here by file, line, column and arm, without module or instance. A line is hit
# when a point on it, or whose statement span holds it, is hit, as in the lcov export.
# Branches are the arms of if and of the conditional operator (points of type branch);
# case items and else-if arms are line points. The lcov export cannot tell the two
# apart, and counts every line with points from two builds as a branch.
lines = collections.defaultdict(dict)  # file -> line -> hits
branches = collections.defaultdict(dict)  # file -> (line, column, arm) -> hits
with open(args.data, errors="replace") as data:
    for record in data:
        if record.startswith("#"):
            continue
        if not record.startswith("C '"):
            sys.exit(f"unparsed line in {args.data}: {record.strip()}")
        body, count = record.rstrip("\n").rsplit("' ", 1)
        keys = dict(item.split("\x02", 1) for item in body[3:].split("\x01") if "\x02" in item)
        source = keys.get("f", "")
        marker = source.find(args.root)
        if marker < 0:
            continue
        source = source[marker:]
        line = int(keys["l"])
        hits = int(count)
        covered = {line}
        for span in keys.get("S", keys["l"]).split(","):
            first, _, last = span.partition("-")
            covered.update(range(int(first), int(last or first) + 1))
        for number in covered:
            lines[source][number] = lines[source].get(number, 0) + hits
        if keys.get("t") == "branch":
            key = (line, int(keys.get("n", 0)), keys.get("o", ""))
            branches[source][key] = branches[source].get(key, 0) + hits


def excluded(name):
    return any(name.startswith(prefix) for prefix in args.exclude)


files = sorted(f for f in set(lines) | set(branches) if not excluded(f))
if not files:
    sys.exit(f"no coverage points under {args.root}")

# FILES WITHOUT POINTS
# Verilator places line points in procedural code only, so a file of instances and
# continuous assignments has none and would otherwise drop out of the table unseen.
listed = []
for list_name in args.files:
    with open(list_name) as file_list:
        for entry in file_list:
            entry = entry.split("//")[0].strip()
            if entry.endswith(".sv") and entry.startswith(args.root) and not excluded(entry):
                if entry not in listed:
                    listed.append(entry)
unseen = [name for name in listed if name not in lines and name not in branches]


def percent(hit, total):
    return 100.0 * hit / total if total else 100.0


def runs(numbers):
    numbers = sorted(numbers)
    spans = []
    for number in numbers:
        if spans and number <= spans[-1][1] + 1:
            spans[-1][1] = number
        else:
            spans.append([number, number])
    return ", ".join(str(a) if a == b else f"{a}-{b}" for a, b in spans)


# TABLE BY UNIT
rows = []
totals = [0, 0, 0, 0]
for name in files:
    line_hit = sum(1 for hits in lines[name].values() if hits)
    branch_hit = sum(1 for hits in branches[name].values() if hits)
    counts = [line_hit, len(lines[name]), branch_hit, len(branches[name])]
    totals = [a + b for a, b in zip(totals, counts)]
    rows.append((name, counts))
rows.append(("total", totals))

width = max(len(name) for name, _ in rows)
print(f"{'file':<{width}}  {'lines':>15}  {'branches':>15}")
for name, (line_hit, line_total, branch_hit, branch_total) in rows:
    print(f"{name:<{width}}  {line_hit:>5}/{line_total:<5} {percent(line_hit, line_total):5.1f}%"
          f"  {branch_hit:>5}/{branch_total:<5} {percent(branch_hit, branch_total):5.1f}%")
if args.exclude:
    print("left out: " + ", ".join(args.exclude))
if unseen:
    print("no coverage points: " + ", ".join(unseen))

# NOT HIT
if args.uncovered:
    def least(row):
        line_hit, line_total, branch_hit, branch_total = row[1]
        return min(percent(line_hit, line_total), percent(branch_hit, branch_total))

    listing = open(args.uncovered, "w")
    for name, _ in sorted(rows[:-1], key=least):
        missed_lines = [line for line, hits in lines[name].items() if not hits]
        missed_branches = collections.defaultdict(list)
        for (line, column, branch), hits in branches[name].items():
            if not hits:
                missed_branches[line].append(branch)
        if missed_lines or missed_branches:
            print(f"{name}:", file=listing)
            if missed_lines:
                print(f"  lines {runs(missed_lines)}", file=listing)
            if missed_branches:
                print("  branches " + ", ".join(f"{line} ({' '.join(sorted(kinds))})"
                                             for line, kinds in sorted(missed_branches.items())), file=listing)

line_percent = percent(totals[0], totals[1])
branch_percent = percent(totals[2], totals[3])
if min(line_percent, branch_percent) < args.target:
    print(f"coverage below {args.target:.0f}%: lines {line_percent:.1f}%, branches {branch_percent:.1f}%")
    sys.exit(1)
