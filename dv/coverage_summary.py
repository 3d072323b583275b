#!/usr/bin/env python3
import argparse
import collections
import sys

parser = argparse.ArgumentParser()
parser.add_argument("info", help="lcov file written by verilator_coverage --write-info")
parser.add_argument("--root", default="rtl/")
parser.add_argument("--exclude", action="append", default=[], help="path prefix left out of the figures")
parser.add_argument("--target", type=float, default=90.0)
parser.add_argument("--uncovered", action="store_true", help="also list the uncovered lines of each file")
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

files = sorted(f for f in set(lines) | set(branches) if not any(f.startswith(e) for e in args.exclude))
if not files:
    sys.exit(f"no coverage points under {args.root}")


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


# TABLE BY FILE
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

# UNCOVERED LINES
if args.uncovered:
    for name in files:
        missed = {line for line, hits in lines[name].items() if not hits}
        missed |= {key[0] for key, hits in branches[name].items() if not hits}
        if missed:
            print(f"{name}: {runs(missed)}")

line_percent = percent(totals[0], totals[1])
branch_percent = percent(totals[2], totals[3])
if min(line_percent, branch_percent) < args.target:
    print(f"coverage below {args.target:.0f}%: lines {line_percent:.1f}%, branches {branch_percent:.1f}%")
    sys.exit(1)
