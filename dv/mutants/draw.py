#!/usr/bin/env python3
import argparse
import hashlib
import random
import re
import subprocess
import tempfile
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
TABLE = Path(__file__).resolve().parent / "mutants.tsv"
NOTE = "# Deliberate test bugs, applied only to copies of the repository by run.sh"
COLUMNS = ["id", "file", "line", "class", "old", "new", "test", "status"]

# TEST OF EACH UNIT
TESTS = {
    "dky_crc32_step": "crc32", "dky_fifo": "fifo", "dky_pedestal_tracker": "pedestal",
    "dky_pz_filter": "pz_filter", "dky_secded": "secded",
    "dky_apb_regs": "apb_regs", "dky_cfg_regs": "apb_regs", "dky_commit_ctrl": "apb_regs",
    "dky_monitor": "apb_regs", "dky_tmr_reg": "apb_regs", "dky_reset_sync": "reset_smoke",
    "dky_trigger_timing": "bcid_wrap", "dky_latency_buffer": "latency_edges",
    "dky_event_builder": "windows", "dky_derandomizer": "overlap",
    "dky_self_test": "shadow", "dky_cfg_selftest": "shadow",
}
DEFAULT_TEST = "e2e_basic"

# LINE FILTERS
DECLARATION = re.compile(
    r"^(logic|input|output|inout|wire|reg|int|integer|genvar|localparam|parameter|typedef|"
    r"module|endmodule|import|function|endfunction|task|endtask|always_ff|always_comb|"
    r"always_latch|for|case|unique|priority|endcase|default\s*:\s*begin|\)|\()\b|"
    r"^(?!return\b)\w+(\s*\[[^]]*\])*\s+\w+(\s*\[[^]]*\])*\s*[;,]?$|^[A-Z_0-9]+\s*(=|,|$)|"
    r"^(end|begin|else|end else)(\s*begin)?(\s*:\s*\w+)?$|^[\w']+\s*:\s*begin$")
CONTROL = {"state", "valid", "en", "enable", "ptr", "pointer", "count", "cnt", "ready", "busy",
           "full", "empty", "push", "pop", "start", "done", "req", "ack", "phase", "pending", "lock",
           "locked", "we", "hold", "stall", "grant", "sel", "select", "fire", "accept", "load", "issue",
           "room", "dirty", "commit", "left", "armed", "active", "run", "last", "first"}
ENABLE = {"valid", "en", "enable", "push", "pop", "we", "start", "req", "grant", "hold", "fire",
          "accept", "load", "issue", "write", "read", "commit"}
CONTROL |= ENABLE
LOGIC = re.compile(r"^return\b|\bif\s*\(|^[|&(?:+^~!-]|(?<![<>=!])<?=(?!=)")


def words(text):
    return set(re.findall(r"[a-z]+", text.lower().replace("_", " ")))


def target(code, end):
    names = re.findall(r"[A-Za-z_]\w*", re.sub(r"\[[^]]*\]", "", code[:end]))
    return re.sub(r"_(q|d|[a-z]\d)$", "", names[-1]) if names else ""


def units():
    files = []
    for entry in (ROOT / "rtl/dky_rtl.f").read_text().splitlines():
        entry = entry.strip()
        if entry.startswith("rtl/") and not entry.endswith("_pkg.sv"):
            files.append(entry)
    return files


def changed_lines(path, revision):
    diff = subprocess.run(["git", "diff", "-U0", revision, "--", path], cwd=ROOT,
                          capture_output=True, text=True, check=True).stdout
    numbers = set()
    for match in re.finditer(r"^@@ -\S+ \+(\d+)(?:,(\d+))? @@", diff, re.M):
        first, count = int(match.group(1)), int(match.group(2) or 1)
        numbers.update(range(first, first + count))
    return numbers


def candidates(path):
    lines = []
    conditional = 0
    for number, text in enumerate((ROOT / path).read_text().splitlines(), 1):
        code = text.split("//")[0].strip()
        if code.startswith("`if"):
            conditional += 1
        elif code.startswith("`endif"):
            conditional -= 1
        if conditional or not code or code.startswith(("`", ".", "/*")) or DECLARATION.search(code):
            continue
        if not LOGIC.search(code) or re.search(r"\bu_\w+\s*\(|rst", code):
            continue
        lines.append((path, number))
    return lines


def classify(code):
    if re.match(r"(end\s+)?(else\s+)?if\s*\(", code):
        return "control"
    end = assignment_end(code)
    if end:
        condition = re.search(r"[=!]=|&&|\|\||[<>]", code[end:])
        return "control" if words(target(code, end)) & CONTROL or condition else "datapath"
    return "control" if words(code) & CONTROL or re.search(r"[=!]=|&&|\|\||[<>]", code) else "datapath"


# OPERATORS
def outside_brackets(code, start):
    depth = 0
    for character in code[:start]:
        depth += {"[": 1, "]": -1}.get(character, 0)
    return depth == 0


def assignment_end(code):
    depth = 0
    for position, character in enumerate(code):
        depth += {"(": 1, "[": 1, "{": 1, ")": -1, "]": -1, "}": -1}.get(character, 0)
        if depth == 0 and character == "=" and code[position - 1:position] not in ("=", "!", ">") \
                and code[position + 1:position + 2] != "=":
            return position + 1
    return 0


def invert_condition(code):
    match = re.search(r"\bif\s*\(", code)
    if match:
        depth, start = 0, match.end() - 1
        for position in range(start, len(code)):
            depth += {"(": 1, ")": -1}.get(code[position], 0)
            if depth == 0:
                return code[:start] + "(!" + code[start:position + 1] + ")" + code[position + 1:]
        return None
    match = re.search(r"(\([^()?]*\)|[\w.]+(\[[^]]*\])?)\s*\?", code)
    if match and match.start() >= assignment_end(code):
        return code[:match.start()] + "!" + code[match.start():]
    return None


def substitute(pattern, replace):
    def operator(code):
        start = assignment_end(code)
        for match in re.finditer(pattern, code[start:]):
            position = start + match.start()
            if outside_brackets(code, position):
                return code[:position] + replace(match.group(0)) + code[start + match.end():]
        return None
    return operator


def constant_off_by_one(code):
    start = assignment_end(code)
    for match in re.finditer(r"\b(\d+)'([dhb])([0-9a-fA-F_]+)\b|(?<!['\w])(\d+)\b(?!')", code[start:]):
        position = start + match.start()
        if not outside_brackets(code, position):
            continue
        if match.group(4):
            value = int(match.group(4))
            text = str(value + 1 if value == 0 else value - 1)
        else:
            width, base = int(match.group(1)), match.group(2)
            value = int(match.group(3).replace("_", ""), {"d": 10, "h": 16, "b": 2}[base])
            value = (value + 1) % (1 << width)
            text = f"{width}'{base}" + {"d": str, "h": lambda v: format(v, "x"),
                                        "b": lambda v: format(v, f"0{width}b")}[base](value)
        return code[:position] + text + code[start + match.end():]
    return None


def bit_index_off_by_one(code):
    for match in re.finditer(r"(?<=[\w\]])\[(\d+)\]|\[([^]:]+):(\d+)\]", code):
        if match.group(1):
            value = int(match.group(1))
            text = f"[{value + 1 if value == 0 else value - 1}]"
        elif int(match.group(3)) > 0:
            text = f"[{match.group(2)}-1:{int(match.group(3)) - 1}]"
        else:
            continue
        return code[:match.start()] + text + code[match.end():]
    return None


def drop_term(code):
    for match in re.finditer(r"\s*(&&|\|\|)\s*", code):
        depth, position = 0, match.end()
        while position < len(code):
            character = code[position]
            depth += {"(": 1, "[": 1, "{": 1, ")": -1, "]": -1, "}": -1}.get(character, 0)
            if depth < 0 or (depth == 0 and (character in ";?:," or code[position:position + 2] in ("&&", "||"))):
                break
            position += 1
        while position > match.end() and code[position - 1] == " ":
            position -= 1
        if position > match.end() and not re.fullmatch(r"\s*begin", code[match.end():position]):
            return code[:match.start()] + code[position:]
    return None


def stuck(value):
    def operator(code):
        end = assignment_end(code)
        constant = re.fullmatch(r"\s*('[01]|\d+'[bdh]\w+);", code[end:])
        enable = target(code, end).split("_")[-1] in ENABLE
        if end and enable and code.endswith(";") and not constant:
            return code[:end] + " " + value + ";"
        match = re.match(r"((end\s+)?(else\s+)?if\s*\()(.*)(\)\s*begin)$", code)
        if match and words(match.group(4)) & ENABLE:
            return match.group(1) + value + match.group(5)
        return None
    return operator


OPERATORS = [
    ("invert", invert_condition),
    ("equality", substitute(r"==|!=", lambda text: "!=" if text == "==" else "==")),
    ("relation", substitute(r"(?<![<>=-])(<=|>=|<|>)(?![<>=])",
                            lambda text: {"<": "<=", "<=": "<", ">": ">=", ">=": ">"}[text])),
    ("sum", substitute(r"(?<=[\w)\]}])\s*[+-]\s*(?=[\w({'$])(?!:)",
                       lambda text: text.replace("+", "-") if "+" in text else text.replace("-", "+"))),
    ("logic", substitute(r"&&|\|\||(?<=[\w)\]}] )[&|](?= )",
                         lambda text: {"&&": "||", "||": "&&", "&": "|", "|": "&"}[text])),
    ("constant", constant_off_by_one),
    ("index", bit_index_off_by_one),
    ("term", drop_term),
    ("stuck0", stuck("'0")),
    ("stuck1", stuck("'1")),
]


def swap_concatenation(code):
    start = assignment_end(code)
    match = re.search(r"\{\s*([\w.]+)\s*,\s*([\w.]+)\s*\}", code[start:])
    if match:
        return code[:start + match.start()] + "{" + match.group(2) + ", " + match.group(1) + "}" + \
            code[start + match.end():]
    return None


# Tried in this order only where no operator of the list applies, so that the
# lines drawn before they were added keep their faults
FALLBACKS = [
    ("xnor", substitute(r"(?<=[\w)\]}] )\^(?= )", lambda text: "~^")),
    ("swap", swap_concatenation),
]


def mutate(path, number, code, seed):
    order = list(OPERATORS)
    random.Random(f"{seed}:{path}:{number}").shuffle(order)
    for _, operator in order + FALLBACKS:
        new = operator(code)
        if new and new != code:
            return new
    return None


# DRAW
def shuffled(items, seed):
    with tempfile.NamedTemporaryFile() as source:
        for block in range(4096):
            source.write(hashlib.sha256(f"{seed}:{block}".encode()).digest())
        source.flush()
        result = subprocess.run(["shuf", f"--random-source={source.name}"], input="\n".join(items) + "\n",
                                capture_output=True, text=True, check=True)
    return result.stdout.split()


def main():
    parser = argparse.ArgumentParser(description="Draw one-line RTL mutants into the table.")
    parser.add_argument("--seed", default="2026")
    parser.add_argument("--control", type=int, default=15)
    parser.add_argument("--datapath", type=int, default=15)
    parser.add_argument("--unit", action="append", default=[],
                        help="draw only from these files, for the share of a unit added later")
    parser.add_argument("--changed-since", metavar="REVISION",
                        help="draw only from lines added or changed since this revision")
    arguments = parser.parse_args()

    lines = TABLE.read_text().splitlines() if TABLE.exists() else []
    rows = [line.split("\t") for line in lines if not line.startswith(("#", "id\t"))]
    taken = {(row[1], row[2]) for row in rows} | {(row[1], row[4]) for row in rows}
    last = max((int(row[0][1:]) for row in rows), default=0)
    wanted = {"control": arguments.control, "datapath": arguments.datapath}
    files = [path for path in units() if not arguments.unit or path in arguments.unit]
    pool = [f"{path}:{number}" for path in files for path, number in candidates(path)]
    if arguments.changed_since:
        changed = {path: changed_lines(path, arguments.changed_since) for path in files}
        pool = [entry for entry in pool
                if int(entry.rsplit(":", 1)[1]) in changed[entry.rsplit(":", 1)[0]]]

    for entry in shuffled(pool, arguments.seed):
        path, number = entry.rsplit(":", 1)
        code = (ROOT / path).read_text().splitlines()[int(number) - 1].split("//")[0].strip()
        if (path, number) in taken or (path, code) in taken:
            continue
        kind = classify(code)
        new = mutate(path, number, code, arguments.seed) if wanted[kind] else None
        if new is None:
            continue
        wanted[kind] -= 1
        unit = Path(path).stem
        test = next((TESTS[key] for key in TESTS if unit.startswith(key)), DEFAULT_TEST)
        last += 1
        rows.append([f"m{last:02d}", path, number, kind, code, new, test, ""])
        if not any(wanted.values()):
            break

    body = "\n".join("\t".join(row) for row in [COLUMNS] + rows)
    TABLE.write_text(f"{NOTE}\n{body}\n")


if __name__ == "__main__":
    main()
