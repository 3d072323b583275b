#!/usr/bin/env python3
import argparse
import collections
import sys

parser = argparse.ArgumentParser()
parser.add_argument("info", help="lcov file written by verilator_coverage --write-info")
parser.add_argument("--root", default="rtl/")
parser.add_argument("--exclude", action="append", default=[], help="path prefix left out of the figures")
parser.add_argument("--files", action="append", default=[], help="file list (.f) of the design, to name the files with no coverage point")
parser.add_argument("--target", type=float, default=90.0)
parser.add_argument("--uncovered", metavar="FILE", help="write the lines and branches not hit to FILE, least covered file first")
args = parser.parse_args()

# READ LCOV RECORDS
lines = collections.defaultdict(dict)  # file -> line -> hits
branches = collections.defaultdict(dict)  # file -> (line, block, branch) -> hits
source = None
with open(args.info) as info:
    for record in info:
        record = record.strip()
        if record.startswith("SF:"):
            source = record[3:]
            marker = source.find(args.root)
            source = source[marker:] if marker >= 0 else None
        elif source is None:
            continue
        elif record.startswith("DA:"):
            line, hits = record[3:].split(",")[:2]
            lines[source][int(line)] = max(lines[source].get(int(line), 0), int(hits))
        elif record.startswith("BRDA:"):
            line, block, branch, hits = record[5:].split(",")
            key = (int(line), block, branch)
            hits = 0 if hits == "-" else int(hits)
            branches[source][key] = max(branches[source].get(key, 0), hits)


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
        for (line, block, branch), hits in branches[name].items():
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
