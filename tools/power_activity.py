#!/usr/bin/env python3
"""Maps the activity of an RTL run onto the synthesized netlist for the power report.

The simulator writes a SAIF file with RTL names, sampled once a clock cycle. The
synthesis register record names the netlist flop and output pin of every RTL register
bit, and whether the pin holds the bit or its complement. This script writes
set_power_activity commands for those pins, for the gated clock outputs (from the
duty of the gate enable) and for the macro read ports and the input ports. OpenSTA
propagates the rest from them.

The SAIF writer numbers the bits of a vector from 0 whatever its declared range, so
a register declared with a low index above 0 finds its top bits missing and its
other bits shifted. Such names are listed, and the run fails if fewer than
MIN_ANNOTATED of the kept flops, or any gate, macro or input, found their activity.
"""

import argparse
import re
import sys
from collections import defaultdict

ICG_CELL = re.compile(r"^\s*(ICG\w+)\s+\\?(\S+)\s*\($")
MACRO_CELL = re.compile(r"^\s*(fakeram\w+)\s+\\?(\S+)\s*\($")
MIN_ANNOTATED = 0.999
INPUT_PORT = re.compile(r"^\s*input\s+(?:\[(\d+):(\d+)\]\s+)?(\w+)\s*;")


def canonical(path):
    """One spelling for a hierarchical bit name: '/' between every scope, no escapes."""
    path = path.replace("\\", "")
    # Generate scopes are joined with '.' in the register record and with '/' here
    return re.sub(r"[./]", "/", path)


def read_saif(path):
    """Returns duration and a map from canonical bit name to (duty, toggles)."""
    duration = None
    scopes = []
    stack = []
    nets = {}
    net_line = re.compile(r"^\((\S+)\s+\(T0 (\d+)\)\s+\(T1 (\d+)\).*\(TC (\d+)\)\)$")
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
                match = net_line.match(line)
                if not match:
                    raise ValueError("unparsed SAIF line: " + line)
                name, low, high, toggles = match.groups()
                total = int(low) + int(high)
                key = canonical("/".join(scopes[2:] + [name]))
                nets[key] = (int(high) / total if total else 0.0, int(toggles))
    if not duration:
        raise ValueError("no DURATION in " + path)
    if len(scopes) != 0:
        raise ValueError("unbalanced SAIF scopes in " + path)
    return duration, nets


def tcl_name(name):
    """Escapes a flat netlist name for an exact get_pins or get_ports pattern."""
    return re.sub(r"([\[\]\\*?])", r"\\\1", name)


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--registers", required=True)
    parser.add_argument("--netlist", required=True)
    parser.add_argument("--saif", required=True)
    parser.add_argument("--out", required=True)
    args = parser.parse_args()

    duration, nets = read_saif(args.saif)
    read_ports = defaultdict(list)
    for key in nets:
        scope, _, bit = key.rpartition("/")
        if bit.startswith("rd_out["):
            read_ports[scope].append(key)
    commands = []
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
            found = nets.get(canonical(source))
            if found is None:
                missing.append(source)
                continue
            duty, toggles = found
            if polarity == "inverted":
                duty = 1.0 - duty
            commands.append("set_power_activity -pins [get_pins {%s/%s}] -activity %.6g -duty %.6g"
                            % (tcl_name(instance), pin, toggles / duration, duty))
            counts["annotated"] += 1

    # GATED CLOCKS AND MACRO READ PORTS
    # A gate passes two edges in each cycle that its enable was high
    inputs = []
    with open(args.netlist) as netlist:
        for line in netlist:
            icg = ICG_CELL.match(line)
            macro = MACRO_CELL.match(line)
            port = INPUT_PORT.match(line)
            if icg:
                counts["clock gates"] += 1
                scope = icg.group(2).rsplit(".", 1)[0]
                found = nets.get(canonical(scope + "/enable_latched"))
                if found is None:
                    missing.append(scope + "/enable_latched")
                    continue
                duty = found[0]
                commands.append("set_power_activity -pins [get_pins {%s/GCLK}] -activity %.6g -duty %.6g"
                                % (tcl_name(icg.group(2)), 2 * duty, duty / 2))
                counts["clock gates annotated"] += 1
            elif macro:
                counts["macros"] += 1
                instance = macro.group(2)
                bits = read_ports.get(canonical(instance), [])
                if not bits:
                    missing.append(instance + "/rd_out")
                    continue
                # A bit of a bus pin is named plainly; only the instance name is escaped
                for key in bits:
                    duty, toggles = nets[key]
                    bit = key.rsplit("/", 1)[1]
                    commands.append("set_power_activity -pins [get_pins {%s/%s}] -activity %.6g -duty %.6g"
                                    % (tcl_name(instance), bit, toggles / duration, duty))
                counts["macros annotated"] += 1
            elif port:
                msb, lsb, name = port.groups()
                if name in ("clk",):
                    continue
                if msb is None:
                    inputs.append(name)
                else:
                    inputs.extend("%s[%d]" % (name, bit) for bit in range(int(lsb), int(msb) + 1))

    # INPUT PORTS
    for name in inputs:
        counts["input bits"] += 1
        found = nets.get(canonical(name))
        if found is None:
            missing.append(name)
            continue
        duty, toggles = found
        commands.append("set_power_activity -input_ports [get_ports {%s}] -activity %.6g -duty %.6g"
                        % (name, toggles / duration, duty))
        counts["input bits annotated"] += 1

    with open(args.out, "w") as out:
        out.write("\n".join(commands) + "\n")

    print("activity window: %d cycles" % duration)
    print("register bits: %d kept, %d merged into a kept flop, %d removed"
          % (counts["kept"], counts["merged"], counts["removed"]))
    print("flop outputs annotated: %d of %d" % (counts["annotated"], counts["kept"]))
    print("clock gate outputs annotated: %d of %d" % (counts["clock gates annotated"], counts["clock gates"]))
    print("macros with annotated read ports: %d of %d" % (counts["macros annotated"], counts["macros"]))
    print("input port bits annotated: %d of %d" % (counts["input bits annotated"], counts["input bits"]))
    for name in missing[:20]:
        print("not in the activity file: " + name)
    print("%d names not in the activity file" % len(missing))
    complete = (counts["annotated"] >= MIN_ANNOTATED * counts["kept"]
                and counts["clock gates annotated"] == counts["clock gates"]
                and counts["macros annotated"] == counts["macros"]
                and counts["input bits annotated"] == counts["input bits"])
    return 0 if complete else 1


if __name__ == "__main__":
    sys.exit(main())
