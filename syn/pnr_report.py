#!/usr/bin/env python3
import argparse
import json
import re
import sys
from pathlib import Path

parser = argparse.ArgumentParser()
parser.add_argument("units", nargs="+", help="layout folders, one a unit, named after the unit")
args = parser.parse_args()

failures = []


def fail(unit, message):
    failures.append(f"{unit}: {message}")


def read_json(unit, path, keys):
    if not path.is_file():
        fail(unit, f"no report {path}")
        return None
    metrics = json.loads(path.read_text())
    missing = [key for key in keys if key not in metrics]
    if missing:
        fail(unit, f"{path} has no {', '.join(missing)}")
        return None
    return [metrics[key] for key in keys]


# TIMING
# Lines "setup WC worst -1.00 total -2.00" from corner_timing.tcl, every check at both corners
TIMING_LINE = re.compile(r"^(setup|hold) (WC|BC) worst (-?[0-9.]+|INF) total (-?[0-9.]+)$")
DRIVE_LINE = re.compile(r"^drive slew (\d+) capacitance (\d+)$")
GATE_LINE = re.compile(r"^gates (\d+) worst slew ([0-9.]+)$")


def read_timing(unit, path):
    if not path.is_file():
        fail(unit, f"no report {path}")
        return None
    slack = {}
    for line in path.read_text().splitlines():
        drive = DRIVE_LINE.match(line)
        if drive:
            slack["drive"] = int(drive.group(1)) + int(drive.group(2))
            continue
        gates = GATE_LINE.match(line)
        if gates:
            slack["gates"] = f"{gates.group(1)} / {float(gates.group(2)):.0f}"
            continue
        match = TIMING_LINE.match(line)
        if not match:
            fail(unit, f"unparsed line in {path}: {line}")
            return None
        check, corner, worst, total = match.groups()
        slack[check, corner] = float(worst.replace("INF", "inf"))
    wanted = [(check, corner) for check in ("setup", "hold") for corner in ("WC", "BC")] + ["drive", "gates"]
    if any(key not in slack for key in wanted):
        fail(unit, f"{path} lacks a check or a corner")
        return None
    return slack


# POWER
# The Total row of report_power, in W; the group rows must parse as well
POWER_ROW = re.compile(r"^(Sequential|Combinational|Clock|Macro|Pad|Total)\s+((?:-?[0-9.e+-]+\s+){4})")
POWER_SKIP = re.compile(r"^(\s*$|Group\s|\s+Power\s|-+$|\s+[0-9.]+%)")


def read_power(unit, path):
    if not path.is_file():
        fail(unit, f"no report {path}")
        return None
    total = None
    for line in path.read_text().splitlines():
        match = POWER_ROW.match(line)
        if match:
            if match.group(1) == "Total":
                total = float(match.group(2).split()[3])
        elif not POWER_SKIP.match(line):
            fail(unit, f"unparsed line in {path}: {line}")
            return None
    if total is None:
        fail(unit, f"{path} has no Total row")
    return total


# UNROUTED NETS
# A signal net of the final DEF with two or more connections and no routed wire
def count_unrouted(unit, path):
    if not path.is_file():
        fail(unit, f"no layout {path}")
        return None
    text = path.read_text()
    section = re.search(r"^NETS (\d+) ;\n(.*?)^END NETS", text, re.M | re.S)
    if not section:
        fail(unit, f"{path} has no NETS section")
        return None
    nets = [net for net in re.split(r"^\s*- ", section.group(2), flags=re.M) if net.strip()]
    if len(nets) != int(section.group(1)):
        fail(unit, f"{path} declares {section.group(1)} nets and holds {len(nets)}")
        return None
    unrouted = 0
    for net in nets:
        connections = len(re.findall(r"\(\s*\S+\s+\S+\s*\)", net.split("+", 1)[0]))
        if connections >= 2 and "ROUTED" not in net:
            unrouted += 1
    return unrouted


# HOLD BUFFERS
# Every hold repair of the flow ends with "Inserted N hold buffers." or "No hold violations
# found.", and the repairs after the clock tree must have run. A repair of setup alone has none.
HOLD_INSERTED = re.compile(r"\bInserted (\d+) hold buffers\.")
HOLD_NONE = re.compile(r"\bNo hold violations found\.")
HOLD_REPAIR = re.compile(r"^repair_timing\b(?!.*\s-setup(\s|$))")


def count_hold_buffers(unit, logs):
    if not (logs / "4_1_cts.log").is_file():
        fail(unit, f"no log {logs / '4_1_cts.log'}")
        return None
    inserted = 0
    for log in sorted(logs.glob("*.log")):
        repairs = results = 0
        for line in log.read_text(errors="replace").splitlines():
            if HOLD_REPAIR.match(line):
                repairs += 1
            match = HOLD_INSERTED.search(line)
            if match:
                inserted += int(match.group(1))
                results += 1
            elif HOLD_NONE.search(line):
                results += 1
        if repairs and results < repairs:
            fail(unit, f"{log} has {repairs} repairs and {results} hold results")
            return None
    return inserted


# RTL COMMIT
def read_commit(unit, path):
    if not path.is_file():
        fail(unit, f"no RTL commit {path}")
        return None
    commit = path.read_text().strip()
    if not re.fullmatch(r"[0-9a-f]{7,40}", commit):
        fail(unit, f"unparsed RTL commit in {path}: {commit}")
        return None
    return commit


# TABLE
rows = []
for folder in map(Path, args.units):
    unit = folder.name
    logs = folder / "logs" / "asap7" / unit / "base"
    results = folder / "results" / "asap7" / unit / "base"
    design = read_json(unit, logs / "6_report.json", [
        "finish__design__instance__count__stdcell",
        "finish__design__instance__area",
        "finish__design__instance__utilization",
        "finish__design__instance__count__macros"])
    drc = read_json(unit, logs / "5_2_route.json", ["detailedroute__route__drc_errors"])
    slack = read_timing(unit, folder / "timing.txt")
    power = read_power(unit, folder / "timing.txt.power_WC")
    unrouted = count_unrouted(unit, results / "6_final.def")
    hold_buffers = count_hold_buffers(unit, logs)
    commit = read_commit(unit, folder / "synth" / "rtl_commit")
    status_file = folder / "eq" / "status"
    equivalence = status_file.read_text().strip() if status_file.is_file() else None
    if equivalence is None:
        fail(unit, "no equivalence result")
    if None in (design, drc, slack, power, unrouted, hold_buffers, commit):
        continue
    cells, area, utilization, macros = design
    drive = slack.pop("drive")
    gates = slack.pop("gates")
    closed = (min(slack.values()) >= 0 and unrouted == 0 and drc[0] == 0)
    rows.append([unit, f"{cells:.0f}", f"{macros:.0f}", f"{area:.0f}", f"{100 * utilization:.1f}",
                 f"{slack['setup', 'WC']:.1f}", f"{slack['hold', 'WC']:.1f}",
                 f"{slack['setup', 'BC']:.1f}", f"{slack['hold', 'BC']:.1f}",
                 f"{hold_buffers} ({100 * hold_buffers / cells:.1f}%)",
                 str(unrouted), f"{drc[0]:.0f}", str(drive), gates, f"{1000 * power:.3f}",
                 "pass" if equivalence == "0" else f"exit {equivalence}" if equivalence else "none",
                 "yes" if closed else "no", commit])
    if not closed:
        fail(unit, "not closed")
    if equivalence not in (None, "0"):
        fail(unit, f"equivalence check ended with exit {equivalence}")

header = ["unit", "cells", "macros", "area um2", "util %", "setup WC", "hold WC", "setup BC",
          "hold BC", "hold buffers", "unrouted", "DRC", "slew/cap", "gates/slew", "power mW",
          "equivalence", "closed", "RTL"]
widths = [max(len(row[column]) for row in rows + [header]) for column in range(len(header))]
for row in [header] + rows:
    print("  ".join(cell.rjust(width) if column else cell.ljust(width)
                    for column, (cell, width) in enumerate(zip(row, widths))))
for failure in failures:
    print(failure)
sys.exit(1 if failures else 0)
