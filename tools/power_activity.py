#!/usr/bin/env python3

import argparse
import re
import sys
from collections import defaultdict

ICG_CELL = re.compile(r"^\s*(ICG\w+)\s+\\?(\S+)\s*\($")
MACRO_CELL = re.compile(r"^\s*(fakeram\w+)\s+\\?(\S+)\s*\($")
TIE_CELL = re.compile(r"^\s*TIE(HI|LO)\w+\s+\\?(\S+)\s*\($")
INPUT_PORT = re.compile(r"^\s*input\s+(?:\[(\d+):(\d+)\]\s+)?(\w+)\s*;")
SAIF_NET = re.compile(r"^\((\S+)\s+\(T0 (\d+)\)\s+\(T1 (\d+)\).*\(TC (\d+)\)\)$")
SAIF_NAME = re.compile(r"^[A-Za-z_][A-Za-z0-9_$.\[\]]*$")
MIN_ANNOTATED = 0.999

# Units of the power table, by the first instance on a cell's path
UNITS = [
    (re.compile(r"^g_lane\[\d+\]\.u_lane\.u_channel_bank\."), "channel bank"),
    (re.compile(r"^g_lane\[\d+\]\.u_lane\."), "lane"),
    (re.compile(r"^u_neighbor_keep\."), "neighbour keep"),
    (re.compile(r"^u_latency_buffer\."), "latency buffer"),
    (re.compile(r"^u_event_builder\."), "event builder"),
    (re.compile(r"^u_derandomizer\."), "derandomizer"),
    (re.compile(r"^u_link_framer\."), "link framer"),
    (re.compile(r"^u_(cfg|apb)_regs\."), "configuration"),
    (re.compile(r"^u_input_capture\."), "input capture"),
    (re.compile(r"^u_(trigger_timing|phase_lock)\."), "trigger and timing"),
    (re.compile(r"^u_self_test\."), "self-test"),
]


def canonical(path):
    """One spelling for a hierarchical bit name: '/' between every scope, no escapes."""
    path = path.replace("\\", "")
    # Generate scopes are joined with '.' in the register record and with '/' in the SAIF file
    return re.sub(r"[./]", "/", path)


def saif_name(name):
    if not SAIF_NAME.match(name):
        raise ValueError("name not writable in SAIF: " + name)
    return re.sub(r"([\[\]])", r"\\\1", name)


def read_rtl_saif(path):
    """Returns the window in cycles and a map from bit name to (cycles high, toggles)."""
    duration = None
    scopes = []
    stack = []
    nets = {}
    with open(path) as saif:
        for raw in saif:
            line = raw.strip()
            if line.startswith("(DURATION"):
                duration = int(line.split()[1].rstrip(")"))
            elif line.startswith("(INSTANCE"):
                scopes.append(line.split()[1])
                stack.append("instance")
            elif line == "(NET":
                stack.append("net")
            elif line == ")":
                if stack and stack.pop() == "instance":
                    scopes.pop()
            elif stack and stack[-1] == "net":
                match = SAIF_NET.match(line)
                if not match:
                    raise ValueError("unparsed SAIF line: " + line)
                name, low, high, toggles = match.groups()
                if int(low) + int(high) != duration:
                    raise ValueError("states do not cover the window: " + line)
                nets[canonical("/".join(scopes[2:] + [name]))] = (int(high), int(toggles))
    if not duration:
        raise ValueError("no DURATION in " + path)
    if scopes:
        raise ValueError("unbalanced SAIF scopes in " + path)
    return duration, nets


def write_saif(path, top, cycles, period, ports, pins):
    """Writes the activity under netlist names, timed in ps so that a cycle is one clock period."""
    window = cycles * period

    def net(name, high, toggles):
        return "      (%s (T0 %d) (T1 %d) (TC %d))\n" % (saif_name(name), window - high, high, toggles)

    with open(path, "w") as out:
        out.write('(SAIFILE\n(SAIFVERSION "2.0")\n(DIRECTION "backward")\n(DESIGN "%s")\n' % top)
        out.write("(DIVIDER / )\n(TIMESCALE 1 ps)\n(DURATION %d)\n(INSTANCE %s\n" % (window, top))
        out.write("  (NET\n")
        for name, (high, toggles) in ports:
            out.write(net(name, high * period, toggles))
        out.write("  )\n")
        for instance in sorted(pins):
            out.write("  (INSTANCE %s\n    (NET\n" % saif_name(instance))
            for pin, high, toggles in pins[instance]:
                out.write(net(pin, high, toggles))
            out.write("    )\n  )\n")
        out.write(")\n)\n")


def map_activity(args):
    cycles, nets = read_rtl_saif(args.saif)
    period = args.period
    read_ports = defaultdict(list)
    for key in nets:
        scope, _, bit = key.rpartition("/")
        if bit.startswith("rd_out["):
            read_ports[scope].append(key)
    pins = defaultdict(list)
    ports = []
    counts = defaultdict(int)
    missing = []

    # FLOP OUTPUTS
    with open(args.registers) as record:
        for line in record:
            if line.startswith("#") or not line.strip():
                continue
            fields = line.rstrip("\n").split("\t")
            if len(fields) < 6:
                raise ValueError("unparsed register record line: " + line)
            source, fate, instance, pin, polarity = fields[:5]
            if fate != "kept":
                counts[fate] += 1
                continue
            counts["kept"] += 1
            # The simulator numbers the bits of a vector from 0 whatever its declared range, so
            # a register whose low index is above 0 is shifted and misses its top bits
            found = nets.get(canonical(source))
            if found is None:
                missing.append(source)
                continue
            high, toggles = found
            if polarity == "inverted":
                high = cycles - high
            pins[instance].append((pin, high * period, toggles))
            counts["annotated"] += 1

    # GATED CLOCKS, TIE CELLS, MACRO READ PORTS AND INPUTS
    # A gate passes two edges, high for half a period, in each cycle its enable was high.
    # Tie outputs are written as still, because OpenSTA would give the output of a cell
    # without inputs its default input activity.
    inputs = []
    with open(args.netlist) as netlist:
        for line in netlist:
            icg = ICG_CELL.match(line)
            macro = MACRO_CELL.match(line)
            tie = TIE_CELL.match(line)
            port = INPUT_PORT.match(line)
            if tie:
                counts["tie cells"] += 1
                level, instance = tie.groups()
                pins[instance].append(("H", cycles * period, 0) if level == "HI" else ("L", 0, 0))
            elif icg:
                counts["clock gates"] += 1
                instance = icg.group(2)
                scope = instance.rsplit(".", 1)[0]
                found = nets.get(canonical(scope + "/enable_latched"))
                if found is None:
                    missing.append(scope + "/enable_latched")
                    continue
                high = found[0]
                pins[instance].append(("GCLK", high * period // 2, 2 * high))
                counts["clock gates annotated"] += 1
            elif macro:
                counts["macros"] += 1
                instance = macro.group(2)
                bits = read_ports.get(canonical(instance), [])
                if not bits:
                    missing.append(instance + "/rd_out")
                    continue
                for key in bits:
                    high, toggles = nets[key]
                    pins[instance].append((key.rsplit("/", 1)[1], high * period, toggles))
                counts["macros annotated"] += 1
            elif port:
                msb, lsb, name = port.groups()
                if name == "clk":
                    continue
                if msb is None:
                    inputs.append(name)
                else:
                    inputs.extend("%s[%d]" % (name, bit) for bit in range(int(lsb), int(msb) + 1))

    for name in inputs:
        counts["input bits"] += 1
        found = nets.get(canonical(name))
        if found is None:
            missing.append(name)
            continue
        ports.append((name, found))
        counts["input bits annotated"] += 1

    write_saif(args.out, args.top, cycles, period, ports, pins)

    written = len(ports) + sum(len(instance_pins) for instance_pins in pins.values())
    print("activity window: %d cycles" % cycles)
    print("register bits: %d kept, %d merged into a kept flop, %d removed"
          % (counts["kept"], counts["merged"], counts["removed"]))
    print("flop outputs annotated: %d of %d" % (counts["annotated"], counts["kept"]))
    print("clock gate outputs annotated: %d of %d" % (counts["clock gates annotated"], counts["clock gates"]))
    print("macros with annotated read ports: %d of %d" % (counts["macros annotated"], counts["macros"]))
    print("input port bits annotated: %d of %d" % (counts["input bits annotated"], counts["input bits"]))
    print("tie cells held still: %d" % counts["tie cells"])
    print("pins written: %d" % written)
    for name in missing[:20]:
        print("not in the activity file: " + name)
    print("%d names not in the activity file" % len(missing))
    complete = (counts["annotated"] >= MIN_ANNOTATED * counts["kept"]
                and counts["clock gates annotated"] == counts["clock gates"]
                and counts["macros annotated"] == counts["macros"]
                and counts["input bits annotated"] == counts["input bits"])
    return 0 if complete else 1


def read_lines(path):
    with open(path) as text:
        return text.read().splitlines()


def fail(message):
    print("power: " + message)
    return 1


def unit_table(args):
    written = None
    for line in read_lines(args.mapping):
        match = re.match(r"^pins written: (\d+)$", line)
        if match:
            written = int(match.group(1))
    if written is None:
        return fail("no pin count in " + args.mapping)

    # ANNOTATION
    counts = {}
    for line in read_lines(args.annotation):
        fields = line.split()
        if len(fields) == 2 and fields[1].isdigit():
            counts[fields[0]] = int(fields[1])
    if not all(name in counts for name in ("cells", "nets", "saif")):
        return fail("no cell, net or annotation count in " + args.annotation)
    nets = counts["nets"]
    annotated = counts["saif"]
    if annotated != written:
        return fail("%d pins annotated from %d written" % (annotated, written))

    # DESIGN TOTAL
    design = None
    for line in read_lines(args.design):
        if line.startswith("Total"):
            design = [float(value) for value in line.split()[1:5]]
    if design is None:
        return fail("no total in " + args.design)

    # INSTANCES
    macros = set()
    with open(args.netlist) as netlist:
        for line in netlist:
            match = MACRO_CELL.match(line)
            if match:
                macros.add(match.group(2))
    instance_line = re.compile(r"^\s*(\S+)\s+(\S+)\s+(\S+)\s+(\S+)\s+(\S+)$")
    units = defaultdict(lambda: [0, 0.0, 0.0, 0.0, 0.0])
    lines = read_lines(args.instances)
    if len(lines) < 3 or not lines[2].startswith("---"):
        return fail("no instance table in " + args.instances)
    for line in lines[3:]:
        match = instance_line.match(line)
        if not match:
            return fail("unparsed instance line: " + line)
        name = match.group(5).replace("\\", "")
        unit = next((label for pattern, label in UNITS if pattern.match(name)), "other")
        if name in macros:
            unit += ", macros"
        row = units[unit]
        row[0] += 1
        for index in range(4):
            row[index + 1] += float(match.group(index + 1))
    cells = sum(row[0] for row in units.values())
    if cells != counts["cells"]:
        return fail("%d instances in the table of %d cells" % (cells, counts["cells"]))
    total = sum(row[4] for row in units.values())
    if abs(total - design[3]) > 1e-3 * design[3]:
        return fail("units sum to %.6g W, the design to %.6g W" % (total, design[3]))

    print("nets %d, annotated from the run %d (%.1f%%), the rest propagated"
          % (nets, annotated, 100.0 * annotated / nets))
    print("\n%-28s %8s %12s %12s %12s %12s" % ("unit", "cells", "internal mW", "switching mW", "leakage mW",
                                                "total mW"))
    for unit in sorted(units):
        count, internal, switching, leakage, power = units[unit]
        print("%-28s %8d %12.3f %12.3f %12.3f %12.3f"
              % (unit, count, internal * 1e3, switching * 1e3, leakage * 1e3, power * 1e3))
    print("%-28s %8d %12.3f %12.3f %12.3f %12.3f"
          % ("total", cells, design[0] * 1e3, design[1] * 1e3, design[2] * 1e3, design[3] * 1e3))
    return 0


def main():
    parser = argparse.ArgumentParser()
    commands = parser.add_subparsers(dest="command", required=True)
    mapping = commands.add_parser("map")
    mapping.add_argument("--registers", required=True)
    mapping.add_argument("--netlist", required=True)
    mapping.add_argument("--saif", required=True)
    mapping.add_argument("--top", required=True)
    mapping.add_argument("--period", type=int, required=True)
    mapping.add_argument("--out", required=True)
    table = commands.add_parser("units")
    table.add_argument("--netlist", required=True)
    table.add_argument("--mapping", required=True)
    table.add_argument("--annotation", required=True)
    table.add_argument("--design", required=True)
    table.add_argument("--instances", required=True)
    args = parser.parse_args()
    if args.command == "map":
        return map_activity(args)
    return unit_table(args)


if __name__ == "__main__":
    sys.exit(main())
