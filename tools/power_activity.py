#!/usr/bin/env python3

import argparse
import contextlib
import gzip
import json
import os
import pickle
import re
import sys
from collections import defaultdict

# A routed netlist carries the first pin on the line of the cell
ICG_CELL = re.compile(r"^\s*(ICG\w+)\s+\\?(\S+)\s*\(")
MACRO_CELL = re.compile(r"^\s*(fakeram\w+)\s+\\?(\S+)\s*\(")
TIE_CELL = re.compile(r"^\s*TIE(HI|LO)\w+\s+\\?(\S+)\s*\(")
INPUT_PORT = re.compile(r"^\s*input\s+(?:\[(\d+):(\d+)\]\s+)?(\w+)\s*;")
PORT = re.compile(r"^\s*(input|output)\s+(?:\[(\d+):(\d+)\]\s+)?(\w+)\s*;")
CELL = re.compile(r"^\s*(\w+)\s+(\\\S+|[\w$]+)\s*\(")
CONNECTION = re.compile(r"\.(\w+)\s*\(\s*(\\\S+|[\w$\[\]]+)?\s*\)")
LIB_CELL = re.compile(r"^\s*cell\s*\(\s*\"?(\w+)\"?\s*\)")
LIB_PIN = re.compile(r"^\s*(?:pin|bus)\s*\(\s*\"?(\w+)\"?\s*\)")
LIB_OUTPUT = re.compile(r"^\s*direction\s*:\s*\"?output\"?\s*;")
SAIF_NET = re.compile(r"^\((\S+)\s+\(T0 (\d+)\)\s+\(T1 (\d+)\).*\(TC (\d+)\)\)$")
SAIF_NAME = re.compile(r"^[A-Za-z_][A-Za-z0-9_$.\[\]]*$")
VECTOR_BIT = re.compile(r"^(.*)\[(\d+)\]$")
MIN_ANNOTATED = 0.999
RUN_BASE = "power_run"
RUN_PEDESTAL = "power_pedestal"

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
    (re.compile(r"^u_trigger_primitive\."), "trigger primitives"),
    (re.compile(r"^u_optimal_filter\."), "optimal filter"),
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
    # The whole design's file is read once for each unit, so its parse is kept beside it
    cache = path + ".pickle"
    if os.path.exists(cache) and os.path.getmtime(cache) >= os.path.getmtime(path):
        with open(cache, "rb") as stored:
            return pickle.load(stored)
    parsed = parse_rtl_saif(path)
    # Units mapped side by side in separate make calls read the same cache, so it is written
    # under a name of its own and renamed once complete
    partial = "%s.%d" % (cache, os.getpid())
    with open(partial, "wb") as stored:
        pickle.dump(parsed, stored)
    os.replace(partial, cache)
    return parsed


def parse_rtl_saif(path):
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


def instance_nets(nets, scope):
    """The nets under one instance of the simulated top, named from that instance."""
    prefix = canonical(scope) + "/"
    inside = {key[len(prefix):]: value for key, value in nets.items() if key.startswith(prefix)}
    if not inside:
        raise ValueError("no activity under " + scope)
    return inside


def box_aliases(path):
    """Ports of a netlist cut at its submodules, by the output pin of the submodule they stand for."""
    with open(path) as record:
        boxes = json.load(record)["boxes"]
    aliases = {}
    for box in boxes:
        for pin, direction, bits in box["pins"]:
            if direction != "output":
                continue
            for bit, name in enumerate(bits):
                aliases[name] = "%s/%s" % (box["name"], pin if len(bits) == 1 else "%s[%d]" % (pin, bit))
    return aliases


def read_record(path):
    """Register bits of the synthesis record: source, fate, instance, pin, polarity, detail."""
    bits = []
    with open(path) as record:
        for line in record:
            if line.startswith("#") or not line.strip():
                continue
            fields = line.rstrip("\n").split("\t")
            if len(fields) < 6:
                raise ValueError("unparsed register record line: " + line)
            bits.append(fields[:6])
    return bits


def netlist_cells(path):
    """Cells of a flat netlist with their connections, and the bits of its input and output ports."""
    cells = []
    ports = {"input": [], "output": []}
    statement = None
    with open(path) as netlist:
        for line in netlist:
            if statement is None:
                port = PORT.match(line)
                if port:
                    direction, msb, lsb, name = port.groups()
                    ports[direction].extend([name] if msb is None else
                                            ["%s[%d]" % (name, bit) for bit in range(int(lsb), int(msb) + 1)])
                    continue
                cell = CELL.match(line)
                if not cell or cell.group(1) == "module":
                    continue
                statement = [cell.group(1), cell.group(2).lstrip("\\"), line]
            else:
                statement[2] += line
            if ");" in statement[2]:
                connections = [(pin, net.lstrip("\\")) for pin, net in CONNECTION.findall(statement[2]) if net]
                cells.append((statement[0], statement[1], connections))
                statement = None
    return cells, ports


def liberty_outputs(paths):
    """Output pins of every cell of the libraries."""
    outputs = defaultdict(set)
    for path in paths:
        opener = gzip.open if path.endswith(".gz") else open
        cell = pin = None
        with opener(path, "rt") as library:
            for line in library:
                match = LIB_CELL.match(line)
                if match:
                    cell, pin = match.group(1), None
                    continue
                match = LIB_PIN.match(line)
                if match:
                    pin = match.group(1)
                elif pin and cell and LIB_OUTPUT.match(line):
                    outputs[cell].add(pin)
    return outputs


def unobservable_cells(netlist, libraries):
    """Cells of a netlist from which no path reaches an output port or a macro."""
    outputs = liberty_outputs(libraries)
    cells, ports = netlist_cells(netlist)
    driver = {}
    inputs = {}
    live_nets = list(ports["output"])
    for cell, instance, connections in cells:
        if cell not in outputs:
            raise ValueError("cell %s of %s not in the libraries" % (cell, instance))
        inputs[instance] = [net for pin, net in connections if pin not in outputs[cell]]
        for pin, net in connections:
            if pin in outputs[cell]:
                driver[net] = instance
        if MACRO_CELL.match("%s %s (" % (cell, instance)):
            live_nets.extend(net for _, net in connections)
    live = set()
    while live_nets:
        instance = driver.get(live_nets.pop())
        if instance is not None and instance not in live:
            live.add(instance)
            live_nets.extend(inputs[instance])
    return {instance for _, instance, _ in cells if instance not in live}


def read_netlist(path):
    """Instances, clock gates, macros, tie cells and input bits of the netlist that is annotated."""
    found = {"instances": set(), "gates": [], "macros": [], "ties": [], "inputs": []}
    with open(path) as netlist:
        for line in netlist:
            icg = ICG_CELL.match(line)
            macro = MACRO_CELL.match(line)
            tie = TIE_CELL.match(line)
            port = INPUT_PORT.match(line)
            cell = CELL.match(line)
            if cell and cell.group(1) != "module":
                found["instances"].add(cell.group(2).lstrip("\\"))
            if tie:
                found["ties"].append(tie.groups())
            elif icg:
                found["gates"].append(icg.group(2))
            elif macro:
                found["macros"].append(macro.group(2))
            elif port:
                msb, lsb, name = port.groups()
                if name == "clk":
                    continue
                if msb is None:
                    found["inputs"].append(name)
                else:
                    found["inputs"].extend("%s[%d]" % (name, bit) for bit in range(int(lsb), int(msb) + 1))
    return found


def layout_removals(args, record, netlist):
    """Kept flops that the layout took out, each with its reason; a live flop that is gone is an error."""
    absent = sorted({bit[2] for bit in record if bit[1] == "kept" and bit[2] not in netlist["instances"]})
    if not absent:
        return {}
    if not args.synth_netlist or not args.libs:
        raise ValueError("%d kept flops not in %s, such as %s, and no synthesized netlist to check them"
                         % (len(absent), args.netlist, absent[0]))
    # The layout deletes logic that reaches no output, such as a flop that only feeds itself
    dead = unobservable_cells(args.synth_netlist, args.libs.split())
    live = [instance for instance in absent if instance not in dead]
    if live:
        raise ValueError("%d kept flops with a path to an output not in %s, such as %s"
                         % (len(live), args.netlist, live[0]))
    counts = [int(match.group(1)) for match in
              (re.match(r"^Removed (\d+) unused instances", line) for line in read_lines(args.layout_log))
              if match] if args.layout_log else []
    if counts != [len(dead)]:
        raise ValueError("%d cells without a path to an output, the layout log %s tells %s removed"
                         % (len(dead), args.layout_log, counts or "none"))
    return {instance: "no path to an output in the synthesized netlist, removed by the layout"
            for instance in absent}


def map_activity(args):
    cycles, nets = read_rtl_saif(args.saif)
    record = read_record(args.registers)
    netlist = read_netlist(args.netlist)
    removals = layout_removals(args, record, netlist)
    if not args.scopes:
        return map_scope(args, cycles, nets, args.out, record, netlist, removals)
    status = 0
    for scope in read_lines(args.scopes):
        prefix = "%s.%s" % (args.out, scope_tag(scope))
        with open(prefix + ".mapping.txt", "w") as report, contextlib.redirect_stdout(report):
            result = map_scope(args, cycles, instance_nets(nets, scope), prefix + ".saif", record, netlist,
                               removals)
        if result:
            print("activity of %s not mapped, see %s.mapping.txt" % (scope, prefix))
            status = 1
    return status


def unpacked_ports(nets, inputs):
    """Input ports that are unpacked arrays, with the element indices and width of each."""
    widths = defaultdict(int)
    for name in inputs:
        match = VECTOR_BIT.match(name)
        if match:
            widths[match.group(1)] += 1
    elements = defaultdict(lambda: defaultdict(int))
    for key in nets:
        match = re.match(r"^(\w+)\[(\d+)\]\[(\d+)\]$", key)
        if match and match.group(1) in widths:
            base, element, bit = match.group(1), int(match.group(2)), int(match.group(3))
            elements[base][element] = max(elements[base][element], bit + 1)
    ports = {}
    for base, sizes in elements.items():
        indices = sorted(sizes)
        width = sizes[indices[0]]
        if all(size == width for size in sizes.values()) and len(indices) * width == widths[base]:
            ports[base] = (indices, width)
    return ports


def element_bit(base, port, bit):
    """Activity name of a bit of a flat unpacked array port."""
    # Synthesis puts the first element of the array in the top bits of the port, and the
    # simulator names each element by its index with its bits numbered from 0. The indices are
    # taken as declared ascending, as [N] declares them.
    indices, width = port
    return "%s[%d][%d]" % (base, indices[len(indices) - 1 - bit // width], bit % width)


def map_scope(args, cycles, nets, out, record, netlist, removals):
    aliases = box_aliases(args.boxes) if args.boxes else {}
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
    dropped = []

    # FLOP OUTPUTS
    # The simulator numbers the bits of a vector from 0 whatever its declared range, so a
    # register whose low index is above 0 is read at its bit less that index, where the file
    # holds exactly as many bits from 0 as the record does
    declared = defaultdict(set)
    for source, *_ in record:
        match = VECTOR_BIT.match(canonical(source))
        if match:
            declared[match.group(1)].add(int(match.group(2)))
    shifted = {}
    for base, indices in declared.items():
        low = min(indices)
        if (low > 0 and indices == set(range(low, low + len(indices)))
                and all("%s[%d]" % (base, index) in nets for index in range(len(indices)))
                and "%s[%d]" % (base, len(indices)) not in nets):
            shifted[base] = low

    for source, fate, instance, pin, polarity, detail in record:
        if fate != "kept":
            counts[fate] += 1
            dropped.append("%s %s: %s" % (fate, source, detail))
            continue
        counts["kept"] += 1
        if instance in removals:
            counts["removed by the layout"] += 1
            dropped.append("removed by the layout %s: %s" % (source, removals[instance]))
            continue
        name = canonical(source)
        match = VECTOR_BIT.match(name)
        if match and match.group(1) in shifted:
            name = "%s[%d]" % (match.group(1), int(match.group(2)) - shifted[match.group(1)])
        found = nets.get(name)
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
    for level, instance in netlist["ties"]:
        counts["tie cells"] += 1
        pins[instance].append(("H", cycles * period, 0) if level == "HI" else ("L", 0, 0))
    for instance in netlist["gates"]:
        counts["clock gates"] += 1
        scope = instance.rsplit(".", 1)[0]
        found = nets.get(canonical(scope + "/enable_latched"))
        if found is None:
            missing.append(scope + "/enable_latched")
            continue
        high = found[0]
        pins[instance].append(("GCLK", high * period // 2, 2 * high))
        counts["clock gates annotated"] += 1
    for instance in netlist["macros"]:
        counts["macros"] += 1
        bits = read_ports.get(canonical(instance), [])
        if not bits:
            missing.append(instance + "/rd_out")
            continue
        for key in bits:
            high, toggles = nets[key]
            pins[instance].append((key.rsplit("/", 1)[1], high * period, toggles))
        counts["macros annotated"] += 1

    input_toggles = 0
    unpacked = unpacked_ports(nets, netlist["inputs"])
    for name in netlist["inputs"]:
        counts["input bits"] += 1
        key = canonical(aliases.get(name, name))
        match = VECTOR_BIT.match(key)
        if key not in nets and match and match.group(1) in unpacked:
            key = element_bit(match.group(1), unpacked[match.group(1)], int(match.group(2)))
        found = nets.get(key)
        if found is None:
            missing.append(name)
            continue
        ports.append((name, found))
        input_toggles += found[1]
        counts["input bits annotated"] += 1

    write_saif(out, args.top, cycles, period, ports, pins)

    written = len(ports) + sum(len(instance_pins) for instance_pins in pins.values())
    present = counts["kept"] - counts["removed by the layout"]
    print("activity window: %d cycles" % cycles)
    print("register bits: %d kept, %d merged into a kept flop, %d removed"
          % (counts["kept"], counts["merged"], counts["removed"]))
    print("kept flops removed by the layout: %d" % counts["removed by the layout"])
    print("flop outputs annotated: %d of %d" % (counts["annotated"], present))
    print("clock gate outputs annotated: %d of %d" % (counts["clock gates annotated"], counts["clock gates"]))
    print("macros with annotated read ports: %d of %d" % (counts["macros annotated"], counts["macros"]))
    print("input port bits annotated: %d of %d" % (counts["input bits annotated"], counts["input bits"]))
    print("tie cells held still: %d" % counts["tie cells"])
    print("input toggles per cycle: %.6f" % (input_toggles / cycles))
    print("pins written: %d" % written)
    for base in sorted(shifted):
        print("read from bit 0 of the activity file: %s, declared from bit %d" % (base, shifted[base]))
    for base in sorted(unpacked):
        indices, width = unpacked[base]
        print("input read by element of the activity file: %s, %d elements of %d bits, element %d in the top bits"
              % (base, len(indices), width, indices[0]))
    for name in missing[:20]:
        print("not in the activity file: " + name)
    print("%d names not in the activity file" % len(missing))
    print("register bits without a flop of their own:")
    for line in dropped:
        print("  " + line)
    complete = (counts["annotated"] >= MIN_ANNOTATED * present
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


def list_instances(args):
    """Scopes of the simulated top that match a pattern, * standing for a generate index."""
    pattern = re.compile("^" + re.escape(canonical(args.pattern)).replace(r"\*", r"\d+") + "$")
    scopes = set()
    _, nets = read_rtl_saif(args.saif)
    for key in nets:
        parts = key.split("/")
        for depth in range(1, len(parts)):
            scope = "/".join(parts[:depth])
            if pattern.match(scope):
                scopes.add(scope)
    if not scopes:
        return fail("no instance matches " + args.pattern)
    for scope in sorted(scopes, key=lambda name: [int(part) if part.isdigit() else part
                                                  for part in re.split(r"(\d+)", name)]):
        print(scope)
    return 0


GROUPS = ("Sequential", "Combinational", "Clock", "Macro", "Pad", "Total")
SCOPE_FILE = re.compile(r"[^A-Za-z0-9_]+")


def scope_tag(scope):
    return SCOPE_FILE.sub("_", scope).strip("_")


def read_power(prefix, written):
    """Groups of one report_power, after checking that every written pin was annotated."""
    counts = {}
    for line in read_lines(prefix + ".annotation.txt"):
        fields = line.split()
        if len(fields) == 2 and fields[1].isdigit():
            counts[fields[0]] = int(fields[1])
    if "saif" not in counts or counts["saif"] != written:
        raise ValueError("%s: %s pins annotated from %d written" % (prefix, counts.get("saif"), written))
    groups = {}
    for line in read_lines(prefix + ".design.txt"):
        fields = line.split()
        if fields and fields[0] in GROUPS:
            try:
                groups[fields[0]] = [float(value) for value in fields[1:5]]
            except ValueError:
                raise ValueError("unparsed power line in %s: %s" % (prefix, line))
    if set(groups) != set(GROUPS):
        raise ValueError("groups missing in %s.design.txt" % prefix)
    return groups


def mapping_figures(path):
    figures = {}
    for line in read_lines(path):
        match = re.match(r"^(pins written|input toggles per cycle|kept flops removed by the layout): (\S+)$",
                         line)
        if match:
            figures[match.group(1)] = float(match.group(2))
    if len(figures) != 3:
        raise ValueError("no pin count, input toggles or layout removals in " + path)
    return figures


def layout_figures(results, logs):
    """Die area in um2, routed wire length in um and wire capacitance in fF of one routed unit."""
    area = length = None
    scale = 1000.0
    with open(results + "/6_final.def") as layout:
        for line in layout:
            match = re.match(r"^UNITS DISTANCE MICRONS (\d+) ;", line)
            if match:
                scale = float(match.group(1))
            match = re.match(r"^DIEAREA \( (-?\d+) (-?\d+) \) \( (-?\d+) (-?\d+) \) ;", line)
            if match:
                x0, y0, x1, y1 = (int(value) for value in match.groups())
                area = (x1 - x0) * (y1 - y0) / scale ** 2
                break
    for line in read_lines(logs + "/5_2_route.log"):
        match = re.match(r"^Total wire length = (\d+(?:\.\d+)?) um\.$", line)
        if match:
            length = float(match.group(1))
    # The nets' totals in the parasitics hold wire capacitance alone, pins coming from the library
    unit = None
    capacitance = 0.0
    with open(results + "/6_final.spef") as spef:
        for line in spef:
            if line.startswith("*C_UNIT"):
                value, name = line.split()[1:3]
                unit = float(value) * {"FF": 1.0, "PF": 1e3}[name.upper()]
            elif line.startswith("*D_NET"):
                capacitance += float(line.split()[2])
    if area is None or length is None or unit is None:
        raise ValueError("no die area, wire length or capacitance unit for " + results)
    return area, length, capacitance * unit


def routed_table(args):
    runs = args.runs.split()
    frequency = 1e12 / args.period
    rows = []
    missing_units = []
    layout = {}
    removed = {}
    commits = {}
    for entry in args.units.split():
        unit, label = entry.split("=")
        folder = "%s/%s" % (args.dir, unit)
        source = read_lines(folder + "/source.txt")
        if not source or source[0] == "not routed":
            missing_units.append(unit)
            continue
        results, logs = source[0].split()
        layout[unit] = layout_figures(results, logs)
        commits[unit] = source[1] if len(source) > 1 else "unknown"
        scopes = read_lines(folder + "/instances.txt")
        if not scopes:
            raise ValueError("no instances of " + unit)
        power = {run: [0.0] * 6 for run in runs}
        toggles = {run: 0.0 for run in runs}
        for scope in scopes:
            for run in runs:
                prefix = "%s/%s.%s" % (folder, run, scope_tag(scope))
                figures = mapping_figures(prefix + ".mapping.txt")
                groups = read_power(prefix, int(figures["pins written"]))
                for index, group in enumerate(GROUPS):
                    power[run][index] += groups[group][3]
                toggles[run] += figures["input toggles per cycle"]
                if figures["kept flops removed by the layout"]:
                    removed[unit] = int(figures["kept flops removed by the layout"])
        rows.append((unit, label.replace("_", " "), len(scopes), power, toggles))

    # TABLE BY UNIT
    # The pedestal run is compared with the run of the same traffic with trigger primitives off
    base, pedestal = RUN_BASE, RUN_PEDESTAL
    if base not in runs or pedestal not in runs:
        return fail("runs %s and %s are both needed, got %s" % (base, pedestal, " ".join(runs)))
    total = GROUPS.index("Total")
    clock = GROUPS.index("Clock")
    print("activity from the RTL of %s" % " ".join(read_lines(args.dir + "/rtl_commit")))
    print("%-22s %-26s %5s" % ("unit", "part of", "inst")
          + "".join(" %16s %9s" % (run + " mW", "clock mW") for run in runs)
          + " %7s %s" % ("ratio", "layout RTL"))
    totals = {run: [0.0] * 6 for run in runs}
    parts = defaultdict(lambda: {run: 0.0 for run in runs})
    for unit, label, count, power, _ in rows:
        print("%-22s %-26s %5d" % (unit, label, count)
              + "".join(" %16.3f %9.3f" % (power[run][total] * 1e3, power[run][clock] * 1e3) for run in runs)
              + " %6.1f%% %s" % (100.0 * power[pedestal][total] / power[base][total], commits[unit]))
        for run in runs:
            parts[label][run] += power[run][total]
            totals[run] = [a + b for a, b in zip(totals[run], power[run])]
    print()
    for label in sorted(parts):
        print(("%-54s" % label + "".join(" %16.3f %9s" % (parts[label][run] * 1e3, "") for run in runs)).rstrip())
    print("%-54s" % "sum of routed instances"
          + "".join(" %16.3f %9.3f" % (totals[run][total] * 1e3, totals[run][clock] * 1e3) for run in runs))
    for run in runs:
        if run != pedestal:
            print("%s over the routed instances: %.3f mW (target at most 120 mW)" % (run, totals[run][total] * 1e3))
    print("%s / %s over the routed instances: %.1f%% (target at most 45%%)"
          % (pedestal, base, 100.0 * totals[pedestal][total] / totals[base][total]))

    # LEFT OUT
    # Top-level nets are taken as one net per input bit of every instance, half the side of a
    # square holding every instance's die long, with the routed units' wire capacitance per um.
    # The clock between units is one such branch per instance, two edges a cycle, wire alone.
    area = sum(layout[unit][0] * count for unit, _, count, _, _ in rows)
    length = sum(layout[unit][1] * count for unit, _, count, _, _ in rows)
    capacitance = sum(layout[unit][2] * count for unit, _, count, _, _ in rows)
    per_um = capacitance / length
    branch = 0.5 * area ** 0.5
    energy = 0.5 * per_um * 1e-15 * branch * args.voltage ** 2
    instances = sum(row[2] for row in rows)
    clock_estimate = 2 * instances * energy * frequency
    print("\nleft out, estimated from the routed units' wires (%.3f fF/um, %.0f um2 of dies):"
          % (per_um, area))
    estimated = {}
    for run in runs:
        toggles = sum(row[4][run] for row in rows)
        wiring = toggles * energy * frequency
        estimated[run] = totals[run][GROUPS.index("Total")] + wiring + clock_estimate
        print("top-level wiring, estimate: %.0f input toggles a cycle on %.0f um each: %.3f mW in %s"
              % (toggles, branch, wiring * 1e3, run))
    print("clock between units, estimate: %d branches of %.0f um, wire alone: %.3f mW"
          % (instances, branch, clock_estimate * 1e3))
    print("routed instances with these estimates: %s, %s / %s %.1f%%"
          % (", ".join("%.3f mW in %s" % (estimated[run] * 1e3, run) for run in runs), pedestal, base,
             100.0 * estimated[pedestal] / estimated[base]))
    for unit in sorted(removed):
        print("%s: %d kept flops of each instance removed by the layout, no path to an output "
              "(named in its mapping reports)" % (unit, removed[unit]))
    for unit in missing_units:
        print("not covered, not routed: " + unit)
    return 1 if missing_units else 0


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
    mapping.add_argument("--scopes", help="file of the unit's instances in the simulated top; "
                         "--out is then the prefix of each instance's files")
    mapping.add_argument("--boxes", help="record of the submodules cut out of the unit")
    mapping.add_argument("--synth-netlist", help="the unit's netlist as synthesis left it, for the flops "
                         "that the layout removed")
    mapping.add_argument("--libs", help="libraries of that netlist, separated by spaces")
    mapping.add_argument("--layout-log", help="log of the layout step that removed unused cells")
    table = commands.add_parser("units")
    table.add_argument("--netlist", required=True)
    table.add_argument("--mapping", required=True)
    table.add_argument("--annotation", required=True)
    table.add_argument("--design", required=True)
    table.add_argument("--instances", required=True)
    routed = commands.add_parser("routed")
    routed.add_argument("--dir", required=True)
    routed.add_argument("--units", required=True, help="UNIT=label pairs")
    routed.add_argument("--runs", required=True)
    routed.add_argument("--period", type=int, required=True)
    routed.add_argument("--voltage", type=float, required=True)
    instances = commands.add_parser("instances")
    instances.add_argument("--saif", required=True)
    instances.add_argument("--pattern", required=True)
    args = parser.parse_args()
    if args.command == "routed":
        return routed_table(args)
    if args.command == "instances":
        return list_instances(args)
    if args.command == "map":
        return map_activity(args)
    return unit_table(args)


if __name__ == "__main__":
    sys.exit(main())
