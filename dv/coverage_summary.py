#!/usr/bin/env python3
import argparse
import collections
import re
import sys

parser = argparse.ArgumentParser()
parser.add_argument("data", help="coverage data merged by verilator_coverage --write")
parser.add_argument("--root", default="rtl/")
parser.add_argument("--exclude", action="append", default=[], help="path prefix left out of the figures")
parser.add_argument("--files", action="append", default=[], help="file list (.f) of the design, to name the files with no coverage point")
parser.add_argument("--target", type=float, default=90.0)
parser.add_argument("--uncovered", metavar="FILE", help="write the lines and branches not hit to FILE, least covered file first")
parser.add_argument("--exclusions", metavar="LIST", help="lines FILE FUNCTION REASON: constant functions left out of the figures")
parser.add_argument("--plan", metavar="RST", help="test plan whose section 'Cover points not hit' lists the cover points allowed to miss")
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
covers = {}  # name -> [checker file, hits]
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

        # A covergroup bin is named group.point.bin and an SVA cover by its label. Both
        # are merged over instances and builds; a bin named hit is the point itself.
        kind = keys.get("t")
        if kind in ("covergroup", "user"):
            if kind == "covergroup":
                name = keys["h"].split(".", 1)[1].removesuffix(".hit")
            else:
                name = keys.get("o", "")
            if not name:
                sys.exit(f"cover point without a name in {args.data}: {record.strip()}")
            covers.setdefault(name, [source, 0])[1] += hits
            continue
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


# EXCLUDED FUNCTIONS
# Each listed function is found in its file, from its header to endfunction. Its lines
# and branches leave the figures, and any of them that was hit stops the run, because
# then the function is not elaboration-only.
problems = []
left_out = []
if args.exclusions:
    with open(args.exclusions) as listing:
        for entry in listing:
            fields = entry.split("#")[0].split(None, 2)
            if not fields:
                continue
            if len(fields) < 3:
                sys.exit(f"exclusion without a reason in {args.exclusions}: {entry.strip()}")
            source, function, reason = fields
            with open(source) as text:
                body = text.read().split("\n")
            header = re.compile(rf"^\s*function\b.*\b{re.escape(function)}\s*\(")
            first = next((n for n, text in enumerate(body, 1) if header.search(text)), None)
            if first is None:
                sys.exit(f"excluded function {function} not found in {source}")
            last = next((n for n, text in enumerate(body, 1)
                         if n > first and re.match(r"\s*endfunction\b", text)), None)
            if last is None:
                sys.exit(f"no endfunction after {function} in {source}")
            span = set(range(first, last + 1))
            hit = [n for n in span if lines[source].get(n)]
            hit += [key[0] for key, count in branches[source].items() if key[0] in span and count]
            if hit:
                problems.append(f"excluded function {function} in {source} was run, at lines {sorted(set(hit))}")
            count = sum(1 for n in span if n in lines[source])
            for n in span:
                lines[source].pop(n, None)
            for key in [key for key in branches[source] if key[0] in span]:
                del branches[source][key]
            left_out.append(f"{source} {function} ({count} lines): {reason.strip()}")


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
for item in left_out:
    print(f"excluded: {item}")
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

# COVER POINTS
# The test plan lists a point that no test can reach as ``name`` in a table row, with
# its reason in the next cell.
waived = {}
if args.plan:
    with open(args.plan) as plan:
        text = plan.read().split("\n")
    start = next((n for n, line in enumerate(text) if line.strip() == "Cover points not hit"), None)
    if start is None:
        sys.exit(f"no section 'Cover points not hit' in {args.plan}")
    for n in range(start + 2, len(text)):
        if n + 1 < len(text) and re.match(r"^[-=~]{4,}$", text[n + 1]) and text[n].strip():
            break
        match = re.match(r"^\s*\* - ``([\w.]+)``\s*$", text[n])
        if match:
            reason = re.match(r"^\s*- (\S.*)$", text[n + 1]) if n + 1 < len(text) else None
            if not reason:
                sys.exit(f"cover point {match.group(1)} listed in {args.plan} without a reason")
            waived[match.group(1)] = reason.group(1)

if not covers:
    problems.append("no cover points in the coverage data")
print()
print(f"{'cover point':<52} {'hits':>9}  checker")
for name in sorted(covers, key=lambda name: (covers[name][0], name)):
    source, hits = covers[name]
    note = ""
    if hits == 0:
        note = "  listed as not hit" if name in waived else "  NOT HIT"
        if name not in waived:
            problems.append(f"cover point {name} was never hit")
    elif name in waived:
        note = "  hit, to be taken off the list of points not hit"
    print(f"{name:<52} {hits:>9}  {source.removeprefix(args.root + 'checkers/')}{note}")
for name in sorted(set(waived) - set(covers)):
    problems.append(f"cover point {name} listed in {args.plan} is not in the data")
hit_count = sum(1 for source, hits in covers.values() if hits)
print(f"cover points: {hit_count} of {len(covers)} hit, {len(waived)} listed as not hit")

line_percent = percent(totals[0], totals[1])
branch_percent = percent(totals[2], totals[3])
if min(line_percent, branch_percent) < args.target:
    problems.append(f"coverage below {args.target:.0f}%: lines {line_percent:.1f}%, branches {branch_percent:.1f}%")
for problem in problems:
    print(problem)
if problems:
    sys.exit(1)
