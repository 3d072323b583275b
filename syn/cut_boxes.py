#!/usr/bin/env python3
import argparse
import json
import re
import sys
from pathlib import Path

parser = argparse.ArgumentParser()
sub = parser.add_subparsers(dest="mode", required=True)
cut = sub.add_parser("cut", help="take the black boxes out of a netlist, their pins becoming ports")
cut.add_argument("netlist")
cut.add_argument("out")
cut.add_argument("record", help="JSON record of the boxes, read by paste")
cut.add_argument("--rtl", nargs="+", required=True, help="sources of the box modules")
cut.add_argument("--buffer", default="BUFx2_ASAP7_75t_R")
paste = sub.add_parser("paste", help="put the boxes back into a netlist made from the cut one")
paste.add_argument("netlist")
paste.add_argument("out")
paste.add_argument("record")
args = parser.parse_args()

NAME = re.compile(r"\\\S+\s|[A-Za-z_][\w$]*(?:\[\d+\])?")
HEADER = re.compile(r"^(.*?module\s+\S+\s*\()(.*?)(\)\s*;)", re.S)
PORT_LINE = re.compile(r"^\s*(input|output)\s+(?:\[(\d+):(\d+)\]\s+)?(\S+)\s*;")
WIRE_LINE = re.compile(r"^\s*wire\s+(\\\S+|\S+)\s*;")
PIN = re.compile(r"^\s*\.(\w+)\((.*)\),?\s*$")


def die(message):
    sys.exit(f"cut_boxes: {message}")


def split_module(path):
    text = Path(path).read_text()
    match = HEADER.match(text)
    if not match:
        die(f"no module header in {path}")
    names = [name.strip() for name in match.group(2).split(",")]
    return match.group(1), names, text[match.end():].splitlines()


def port_bits(lines):
    bits = {}
    for line in lines:
        match = PORT_LINE.match(line)
        if match:
            direction, high, low, name = match.groups()
            if high is None:
                bits[name] = direction
            else:
                for index in range(min(int(high), int(low)), max(int(high), int(low)) + 1):
                    bits[f"{name}[{index}]"] = direction
    return bits


def pin_bits(text):
    names = [name.strip() for name in NAME.findall(text.strip().strip("{}") + " ")]
    return list(reversed(names))  # bit 0 first


def rtl_directions(files):
    directions = {}
    for file in files:
        module = None
        for line in Path(file).read_text().splitlines():
            found = re.match(r"^\s*module\s+(\w+)", line)
            if found:
                module = found.group(1)
            found = re.match(r"^\s*(input|output)\b.*?(\w+)\s*,?\s*(//.*)?$", line)
            if module and found:
                directions[module, found.group(2)] = found.group(1)
    return directions


# CUT
def do_cut():
    head, names, lines = split_module(args.netlist)
    directions = rtl_directions(args.rtl)
    box_types = {module for module, _ in directions}
    ports = port_bits(lines)

    boxes = []
    kept = []
    index = 0
    while index < len(lines):
        words = lines[index].split()
        if not words or words[0] not in box_types:
            kept.append(lines[index])
            index += 1
            continue
        start = index
        while not lines[index].strip().startswith(");"):
            index += 1
        name = lines[start].rstrip(" (").split()[-1]
        pins = []
        for line in lines[start + 1:index]:
            match = PIN.match(line)
            if not match:
                die(f"unparsed pin line of {name}: {line}")
            pin, text = match.groups()
            if (words[0], pin) not in directions:
                die(f"no direction for {words[0]}.{pin}")
            pins.append([pin, directions[words[0], pin], pin_bits(text)])
        boxes.append({"header": lines[start], "name": name, "pins": pins})
        index += 1
    if not boxes:
        die("no black box found")

    # A net that a box drives and the remaining logic reads, or that the remaining logic drives
    # for a box, becomes a port named after the pin on it, the driving pin first. A box output
    # that drives an output port reaches it through a buffer from a port of its own. A net
    # between boxes alone becomes a wire of the pasted netlist.
    used = set()
    for line in kept:
        if not WIRE_LINE.match(line):
            used.update(name.strip() for name in NAME.findall(line))
    taken = {re.sub(r"\[.*", "", name) for name in ports}
    renames = {}
    added = []
    buffers = []
    wires = []

    def new_name(box, pin, bits, bit):
        name = pin if len(bits) == 1 else f"{pin}_{bit}"
        if name in taken:
            name = f"{box['name']}_{name}"
        taken.add(name)
        return name

    for wanted in ("output", "input"):
        for box in boxes:
            for entry in box["pins"]:
                pin, direction, bits = entry
                if direction != wanted:
                    continue
                for bit, net in enumerate(bits):
                    if net in renames or (net in ports and not (
                            direction == "output" and ports[net] == "output")):
                        continue
                    name = new_name(box, pin, bits, bit)
                    if direction == "output" and ports.get(net) == "output":
                        added.append((name, "input"))
                        buffers.append((name, net))
                        bits[bit] = name
                        continue
                    renames[net] = name
                    if direction == "input":
                        added.append((name, "output"))
                    elif net in used:
                        added.append((name, "input"))
                    else:
                        wires.append(name)
    for box in boxes:
        for pin, direction, bits in box["pins"]:
            bits[:] = [renames.get(net, net) for net in bits]

    def rename(line):
        return NAME.sub(lambda m: renames.get(m.group(0).strip(), m.group(0).strip())
                        + (" " if m.group(0)[-1].isspace() else ""), line)

    body = []
    for line in kept:
        wire = WIRE_LINE.match(line)
        if wire and wire.group(1).strip() in renames:
            continue
        body.append(rename(line))
    # Declarations go before any use, or a reader takes the name as an implicit net
    last_port = max(index for index, line in enumerate(body) if PORT_LINE.match(line))
    body[last_port + 1:last_port + 1] = [f"  {direction} {port};" for port, direction in added]
    end = max(index for index, line in enumerate(body) if line.strip() == "endmodule")
    body[end:end] = [f"  {args.buffer} cut_buffer_{number} (.A({port}), .Y({net}));"
                     for number, (port, net) in enumerate(buffers)]
    header = head + ", ".join(names + [port for port, _ in added]) + ");"
    Path(args.out).write_text(header + "\n".join(body) + "\n")

    record = {"boxes": boxes, "ports": [port for port, _ in added], "wires": wires}
    Path(args.record).write_text(json.dumps(record, indent=1))
    print(f"cut {len(boxes)} boxes: {len(added)} ports, {len(buffers)} of them through buffers, "
          f"{len(wires)} nets between boxes alone")


# PASTE
def spaced(name):
    return name + " " if name.startswith("\\") else name


def do_paste():
    record = json.loads(Path(args.record).read_text())
    cut_ports = set(record["ports"])
    head, names, lines = split_module(args.netlist)
    missing = cut_ports - set(names)
    if missing:
        die(f"{len(missing)} cut ports missing, such as {sorted(missing)[0]}")
    out = [head + ", ".join(name for name in names if name not in cut_ports) + ");"]
    out.extend(f"  wire {name};" for name in record["wires"])
    for line in lines:
        match = PORT_LINE.match(line)
        if match and match.group(4) in cut_ports:
            out.append(f"  wire {match.group(4)};")
            continue
        if line.strip() == "endmodule":
            # The check's box models are those of the reference, which take no parameters
            for box in record["boxes"]:
                out.append(re.sub(r"\s*#\(.*\)\s*", " ", box["header"]))
                out.append(",\n".join(f"    .{pin}({{ {', '.join(map(spaced, reversed(bits)))} }})"
                                      for pin, _, bits in box["pins"]))
                out.append("  );")
        out.append(line)
    Path(args.out).write_text("\n".join(out) + "\n")
    print(f"pasted {len(record['boxes'])} boxes")


do_cut() if args.mode == "cut" else do_paste()
