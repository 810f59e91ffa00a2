#!/usr/bin/env python3
import argparse
import hashlib
import os
import re
import subprocess
import sys

HEADER = (
    "# Deliberate test bugs. Each row is planted in a copy of the tree under build/mutants/ "
    "by dv/mutants/run.py, never in the sources. Rows are only added, and a row leaves only "
    "when it does not build or its line is gone."
)
COLUMNS = ["id", "unit", "kind", "file", "line", "operator", "old", "new", "test"]

# LINES THAT ARE NEVER DRAWN
SKIP_START = re.compile(
    r"^\s*(module|endmodule|import|input|output|inout|logic|wire|reg|bit|int|integer|"
    r"localparam|parameter|typedef|genvar|for|generate|endgenerate|function|endfunction|"
    r"task|endtask|package|endpackage|interface|endinterface|begin|end|endcase|default|"
    r"always_ff|always_comb|always_latch|always|initial|case|unique|priority|else\s*$|"
    r"`|\.|\)|#|\{|\}|cal_\w+\s)"
)
CONTROL_NAME = re.compile(
    r"(valid|ready|push|pop|_en\b|enable|state|count|cnt|ptr|level|full|empty|busy|pend|live|"
    r"credit|_ok\b|hit|miss|stall|hold|admit|abort|start|eop|_end\b|sweep|idle|parity|sel|"
    r"grant|req|ack|last|first|flag|err|keep|drop|punt|take|load|wrap|room|done|open|poison)",
    re.IGNORECASE,
)
ENABLE_NAME = re.compile(
    r"(valid|ready|push|pop|_en\b|^en\b|enable|_we\b|^we\b|_re\b|^re\b|load|take|accept|grant|"
    r"write|read_now|fire|start|release|clear|admit|drop)",
    re.IGNORECASE,
)
CONSTANT = re.compile(r"^\s*('[01]|\d*'[bdh][0-9a-fA-F_]+|\d+|[A-Z][A-Z0-9_]*)\s*$")
CONDITION = re.compile(r"\b(if|else\s+if)\s*\(")
COMPARE = re.compile(r"==|!=|(?<![<>=!])(<|>)(?![<>=])|<=|>=")
ASSIGN = re.compile(r"^\s*(assign\s+)?([A-Za-z_][\w\.\[\]:]*)\s*(<=|=)\s*(.*);\s*$")
COUNTER = re.compile(r"[+-]\s*(1|\w*'\(?1\)?|\d*'[bdh]1)\b")


def code_part(text):
    index = text.find("//")
    return text if index < 0 else text[:index]


def matching_paren(text, start):
    depth = 0
    for index in range(start, len(text)):
        if text[index] == "(":
            depth += 1
        elif text[index] == ")":
            depth -= 1
            if depth == 0:
                return index
    return -1


def outside_brackets(text):
    """Flags the positions of text that lie inside [ ] selects."""
    inside = [False] * len(text)
    depth = 0
    for index, char in enumerate(text):
        if char == "[":
            depth += 1
        inside[index] = depth > 0
        if char == "]":
            depth = max(depth - 1, 0)
    return inside


def rhs_start(code):
    match = ASSIGN.match(code)
    if match:
        return match.start(4)
    return 0


# OPERATORS
# Each takes the code part of a line and returns the changed code or None.


def negate_condition(code):
    match = CONDITION.search(code)
    if not match:
        return None
    open_index = match.end() - 1
    close_index = matching_paren(code, open_index)
    if close_index < 0:
        return None
    inner = code[open_index + 1 : close_index]
    return code[: open_index + 1] + "!(" + inner + ")" + code[close_index:]


def swap_equality(code):
    start = rhs_start(code)
    match = re.compile(r"==|!=").search(code, start)
    if not match:
        return None
    new = "!=" if match.group() == "==" else "=="
    return code[: match.start()] + new + code[match.end() :]


def shift_relation(code):
    start, end = rhs_start(code), len(code)
    condition = CONDITION.search(code)
    if condition:
        start, end = condition.end(), matching_paren(code, condition.end() - 1)
    pattern = re.compile(r"<=|>=|(?<![<>=!])<(?![<=])|(?<![<>=-])>(?![>=])")
    match = pattern.search(code, start, max(end, start))
    if not match:
        return None
    new = {"<": "<=", "<=": "<", ">": ">=", ">=": ">"}[match.group()]
    return code[: match.start()] + new + code[match.end() :]


def swap_logic(code):
    match = re.compile(r"&&|\|\|").search(code, rhs_start(code))
    if not match:
        return None
    new = "||" if match.group() == "&&" else "&&"
    return code[: match.start()] + new + code[match.end() :]


def drop_negation(code):
    match = re.compile(r"!(?!=)|~(?![\^&|])").search(code, rhs_start(code))
    if not match:
        return None
    return code[: match.start()] + code[match.end() :]


def constant_plus_one(code):
    start = rhs_start(code)
    inside = outside_brackets(code)
    pattern = re.compile(r"(?<![\w'$.])(\d+'[dD])?(\d+)(?![\w'.])")
    for match in pattern.finditer(code, start):
        if inside[match.start()] or code.startswith(")'", match.end()):
            continue
        prefix = match.group(1) or ""
        value = int(match.group(2)) + 1
        return code[: match.start()] + prefix + str(value) + code[match.end() :]
    return None


def swap_add(code):
    start = rhs_start(code)
    inside = outside_brackets(code)
    pattern = re.compile(r"(?<=[\w)\]'])\s*([+-])(?![+:=-])")
    constant = re.compile(r"^([A-Z][A-Z0-9_]*|\d+)$")
    for match in pattern.finditer(code, start):
        if inside[match.start(1)]:
            continue
        # Arithmetic on parameters alone only sizes things
        before = re.search(r"(\w+)\s*$", code[: match.start(1)])
        after = re.match(r"\s*(\w+)", code[match.end(1) :])
        if before and after and constant.match(before.group(1)) and constant.match(after.group(1)):
            continue
        new = "-" if match.group(1) == "+" else "+"
        return code[: match.start(1)] + new + code[match.end(1) :]
    return None


def flip_bit(code):
    match = re.compile(r"1'b[01]").search(code, rhs_start(code))
    if not match:
        return None
    new = "1'b1" if match.group() == "1'b0" else "1'b0"
    return code[: match.start()] + new + code[match.end() :]


def swap_index(code):
    match = re.compile(r"\[(\d+)\]").search(code)
    if not match:
        return None
    value = int(match.group(1)) ^ 1
    return code[: match.start()] + f"[{value}]" + code[match.end() :]


def stuck_enable(code):
    match = ASSIGN.match(code)
    if not match or not ENABLE_NAME.search(match.group(2).split(".")[-1]):
        return None
    if CONSTANT.match(match.group(4)):
        return None
    return code[: match.start(4)] + "1'b0;" + code[match.end(4) + 1 :]


OPERATORS = {
    "negate-condition": negate_condition,
    "swap-equality": swap_equality,
    "shift-relation": shift_relation,
    "swap-logic": swap_logic,
    "drop-negation": drop_negation,
    "constant-plus-one": constant_plus_one,
    "swap-add": swap_add,
    "flip-bit": flip_bit,
    "swap-index": swap_index,
    "stuck-enable": stuck_enable,
}
CONTROL_OPERATORS = [
    "negate-condition",
    "swap-equality",
    "shift-relation",
    "swap-logic",
    "drop-negation",
    "constant-plus-one",
    "swap-add",
    "flip-bit",
    "stuck-enable",
]
DATAPATH_OPERATORS = ["constant-plus-one", "swap-add", "flip-bit", "swap-index", "drop-negation", "swap-equality"]


# CANDIDATES


def classify(code):
    """Returns control, datapath or None for a line that is never drawn."""
    if not code.strip() or SKIP_START.match(code) or "$" in code or "\t" in code:
        if not CONDITION.search(code):
            return None
    condition = CONDITION.search(code)
    if condition:
        close_index = matching_paren(code, condition.end() - 1)
        inner = code[condition.end() : close_index] if close_index > 0 else code[condition.end() :]
        # A condition on parameters alone is a generate choice, and a fault on the reset
        # condition only holds the design in reset
        if inner.strip() == "rst" or not re.search(r"\b[a-z]\w*", inner):
            return None
        return "control"
    match = ASSIGN.match(code)
    if not match:
        return None
    target, value = match.group(2), match.group(4)
    if CONSTANT.match(value) or CONTROL_NAME.search(target) or COMPARE.search(value) or "&&" in value or "||" in value:
        return "control"
    if COUNTER.search(value) and target.split("[")[0] in value:
        return "control"
    return "datapath"


def mutations(code, kind):
    names = CONTROL_OPERATORS if kind == "control" else DATAPATH_OPERATORS
    found = []
    for name in names:
        new = OPERATORS[name](code)
        if new is not None and new != code:
            found.append((name, new))
    return found


def unit_files(list_path):
    files = []
    with open(list_path, encoding="utf-8") as handle:
        for text in handle:
            words = text.split()
            if not words or words[0].startswith(("-", "+", "//", "#")):
                continue
            if words[0].endswith(".sv") and not words[0].endswith("_pkg.sv"):
                files.append(words[0])
    return files


def candidates(lists):
    found = {"control": [], "datapath": []}
    for list_path in lists:
        unit = os.path.basename(os.path.dirname(list_path))
        for path in unit_files(list_path):
            with open(path, encoding="utf-8") as handle:
                for number, text in enumerate(handle, 1):
                    text = text.rstrip("\n")
                    code = code_part(text)
                    kind = classify(code)
                    if kind and mutations(code, kind):
                        found[kind].append((unit, path, number, text))
    return found


def shuffle_pick(items, count, seed_file):
    """Draws count items with shuf, fed by the fixed seed file."""
    if count <= 0 or not items:
        return []
    output = subprocess.run(
        ["shuf", "-i", f"0-{len(items) - 1}", "-n", str(count), f"--random-source={seed_file}"],
        check=True,
        capture_output=True,
        text=True,
    ).stdout
    return [items[int(word)] for word in output.split()]


def pick_operator(options, path, number, text):
    digest = hashlib.sha256(f"{path}:{number}:{text}".encode()).digest()
    return options[int.from_bytes(digest[:4], "big") % len(options)]


# TABLE


def read_table(path):
    rows = []
    if not os.path.exists(path):
        return rows
    with open(path, encoding="utf-8") as handle:
        for text in handle:
            if text.startswith("#") or not text.strip():
                continue
            fields = text.rstrip("\n").split("\t")
            if fields[0] == "id":
                continue
            rows.append(dict(zip(COLUMNS, fields)))
    return rows


def main():
    parser = argparse.ArgumentParser(description="Draw RTL lines for mutants and add them to the table.")
    parser.add_argument("--table", required=True)
    parser.add_argument("--seed-file", required=True, help="fixed file that feeds shuf")
    parser.add_argument("--count", type=int, default=30, help="rows to add, half of them in control logic")
    parser.add_argument("--test", action="append", default=[], metavar="UNIT=TEST", help="catching test for a unit")
    parser.add_argument("lists", nargs="+", help="file lists of the units")
    args = parser.parse_args()

    missing = [path for path in args.lists + [args.seed_file] if not os.path.isfile(path)]
    if missing:
        sys.exit("mutants: missing " + " ".join(missing))
    tests = dict(item.split("=", 1) for item in args.test)

    rows = read_table(args.table)
    taken = {(row["file"], row["old"]) for row in rows}
    pools = candidates(args.lists)
    for kind in pools:
        pools[kind] = [item for item in pools[kind] if (item[1], item[3]) not in taken]

    control_count = (args.count + 1) // 2
    drawn = [("control", item) for item in shuffle_pick(pools["control"], control_count, args.seed_file)]
    drawn += [
        ("datapath", item) for item in shuffle_pick(pools["datapath"], args.count - control_count, args.seed_file)
    ]
    if len(drawn) < args.count:
        sys.exit(f"mutants: only {len(drawn)} lines to draw from, {args.count} asked")

    next_id = 1 + max([int(row["id"][1:]) for row in rows] or [0])
    new_rows = []
    for kind, (unit, path, number, text) in drawn:
        code = code_part(text)
        operator, new_code = pick_operator(mutations(code, kind), path, number, text)
        new_text = new_code + text[len(code) :]
        new_rows.append(
            {
                "id": f"M{next_id:02d}",
                "unit": unit,
                "kind": kind,
                "file": path,
                "line": str(number),
                "operator": operator,
                "old": text,
                "new": new_text,
                "test": tests.get(unit, "-"),
            }
        )
        next_id += 1

    write_header = not os.path.exists(args.table)
    with open(args.table, "a", encoding="utf-8") as handle:
        if write_header:
            handle.write(HEADER + "\n")
            handle.write("\t".join(COLUMNS) + "\n")
        for row in new_rows:
            handle.write("\t".join(row[column] for column in COLUMNS) + "\n")
    print(f"mutants: added {len(new_rows)} rows to {args.table}")


if __name__ == "__main__":
    main()
