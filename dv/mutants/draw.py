#!/usr/bin/env python3
import argparse
import hashlib
import os
import re
import subprocess
import sys

HEADER = ("# Deliberate test bugs. Each row is planted in a copy of the tree under build/mutants/ by "
          "dv/mutants/run.py, never in the sources. Rows are only added, and a row leaves only when it does not "
          "build or its line is gone.")
COLUMNS = ["id", "unit", "kind", "file", "line", "operator", "old", "new", "test"]

# LINES THAT ARE NEVER DRAWN
SKIP_START = re.compile(
    r"^\s*(module|endmodule|import|input|output|inout|logic|wire|reg|bit|int|integer|"
    r"localparam|parameter|typedef|genvar|for|generate|endgenerate|function|endfunction|"
    r"task|endtask|package|endpackage|interface|endinterface|begin|end|endcase|default|"
    r"always_ff|always_comb|always_latch|always|initial|case|unique|priority|else\s*$|"
    r"`|\.|\)|#|\{|\}|cal_\w+\s)")
CONTROL_NAME = re.compile(
    r"(valid|ready|push|pop|_en\b|enable|state|count|cnt|ptr|level|full|empty|busy|pend|live|"
    r"credit|_ok\b|hit|miss|stall|hold|admit|abort|start|eop|_end\b|sweep|idle|parity|sel|"
    r"grant|req|ack|last|first|flag|err|keep|drop|punt|take|load|wrap|room|done|open|poison)", re.IGNORECASE)
ENABLE_NAME = re.compile(
    r"(valid|ready|push|pop|_en\b|^en\b|enable|_we\b|^we\b|_re\b|^re\b|load|take|accept|grant|"
    r"write|read_now|fire|start|release|clear|admit|drop)", re.IGNORECASE)
CONSTANT = re.compile(r"^\s*('[01]|\d*'[bdh][0-9a-fA-F_]+|\d+|[A-Z][A-Z0-9_]*)\s*$")
CONDITION = re.compile(r"\b(if|else\s+if)\s*\(")
COMPARE = re.compile(r"==|!=|(?<![<>=!])(<|>)(?![<>=])|<=|>=")
ASSIGN = re.compile(r"^\s*(assign\s+)?([A-Za-z_][\w\.\[\]:]*)\s*(<=|=)\s*(.*);\s*$")
COUNTER = re.compile(r"[+-]\s*(1|\w*'\(?1\)?|\d*'[bdh]1)\b")
RELATION = re.compile(r"<=|>=|(?<![<>=!])<(?![<=])|(?<![<>=-])>(?![>=])")
NUMBER = re.compile(r"(?<![\w'$.])(\d+'[dD])?(\d+)(?![\w'.])")
ADD = re.compile(r"(?<=[\w)\]'])\s*([+-])(?![+:=-])")
PARAMETER = re.compile(r"^([A-Z][A-Z0-9_]*|\d+)$")


def closing_paren(text, start):
    depth = 0
    for index in range(start, len(text)):
        depth += {"(": 1, ")": -1}.get(text[index], 0)
        if text[index] == ")" and depth == 0:
            return index
    return -1


def in_select(text):
    flags, depth = [], 0
    for char in text:
        depth += char == "["
        flags.append(depth > 0)
        depth = max(depth - (char == "]"), 0)
    return flags


def right_side(code):
    match = ASSIGN.match(code)
    return match.start(4) if match else 0


def replace(code, start, end, new):
    return code[:start] + new + code[end:]


# OPERATORS
# Each takes the code part of a line and returns it changed, or None

def negate_condition(code):
    match = CONDITION.search(code)
    close = closing_paren(code, match.end() - 1) if match else -1
    return None if close < 0 else replace(code, match.end(), close, "!(" + code[match.end():close] + ")")


def shift_relation(code):
    start, end = right_side(code), len(code)
    condition = CONDITION.search(code)
    if condition:
        start, end = condition.end(), closing_paren(code, condition.end() - 1)
    match = RELATION.search(code, start, max(end, start))
    return match and replace(code, *match.span(), {"<": "<=", "<=": "<", ">": ">=", ">=": ">"}[match.group()])


def constant_plus_one(code):
    selects = in_select(code)
    for match in NUMBER.finditer(code, right_side(code)):
        if not selects[match.start()] and not code.startswith(")'", match.end()):
            return replace(code, *match.span(), (match.group(1) or "") + str(int(match.group(2)) + 1))
    return None


def swap_add(code):
    selects = in_select(code)
    for match in ADD.finditer(code, right_side(code)):
        # Arithmetic on parameters alone only sizes things
        before = re.search(r"(\w+)\s*$", code[:match.start(1)])
        after = re.match(r"\s*(\w+)", code[match.end(1):])
        if selects[match.start(1)] or (before and after and PARAMETER.match(before.group(1))
                                       and PARAMETER.match(after.group(1))):
            continue
        return replace(code, *match.span(1), "-" if match.group(1) == "+" else "+")
    return None


def swap_index(code):
    match = re.search(r"\[(\d+)\]", code)
    return match and replace(code, *match.span(), f"[{int(match.group(1)) ^ 1}]")


def stuck_enable(code):
    match = ASSIGN.match(code)
    if not match or not ENABLE_NAME.search(match.group(2).split(".")[-1]) or CONSTANT.match(match.group(4)):
        return None
    return code[:match.start(4)] + "1'b0;" + code[match.end(4) + 1:]


def swap_on_right(pattern, table):
    def operator(code):
        match = re.compile(pattern).search(code, right_side(code))
        return match and replace(code, *match.span(), table[match.group()])
    return operator


OPERATORS = {
    "negate-condition": negate_condition,
    "swap-equality": swap_on_right(r"==|!=", {"==": "!=", "!=": "=="}),
    "shift-relation": shift_relation,
    "swap-logic": swap_on_right(r"&&|\|\|", {"&&": "||", "||": "&&"}),
    "drop-negation": swap_on_right(r"!(?!=)|~(?![\^&|])", {"!": "", "~": ""}),
    "constant-plus-one": constant_plus_one,
    "swap-add": swap_add,
    "flip-bit": swap_on_right(r"1'b[01]", {"1'b0": "1'b1", "1'b1": "1'b0"}),
    "swap-index": swap_index,
    "stuck-enable": stuck_enable,
}
CONTROL_OPERATORS = ["negate-condition", "swap-equality", "shift-relation", "swap-logic", "drop-negation",
                     "constant-plus-one", "swap-add", "flip-bit", "stuck-enable"]
DATAPATH_OPERATORS = ["constant-plus-one", "swap-add", "flip-bit", "swap-index", "drop-negation", "swap-equality"]


# CANDIDATES

def classify(code):
    condition = CONDITION.search(code)
    if condition:
        # A condition on parameters alone is a generate choice, and a fault on the reset condition only holds the
        # design in reset
        close = closing_paren(code, condition.end() - 1)
        inner = code[condition.end():close] if close > 0 else code[condition.end():]
        return None if inner.strip() == "rst" or not re.search(r"\b[a-z]\w*", inner) else "control"
    match = ASSIGN.match(code)
    if not code.strip() or SKIP_START.match(code) or "$" in code or "\t" in code or not match:
        return None
    target, value = match.group(2), match.group(4)
    if CONSTANT.match(value) or CONTROL_NAME.search(target) or COMPARE.search(value) or "&&" in value or "||" in value:
        return "control"
    return "control" if COUNTER.search(value) and target.split("[")[0] in value else "datapath"


def mutations(code, kind):
    found = [(name, OPERATORS[name](code)) for name in (CONTROL_OPERATORS if kind == "control" else DATAPATH_OPERATORS)]
    return [(name, new) for name, new in found if new is not None and new != code]


def candidates(lists, unit_prefix):
    found = {"control": [], "datapath": []}
    for list_path in lists:
        unit = unit_prefix + os.path.basename(os.path.dirname(list_path))
        with open(list_path, encoding="utf-8") as handle:
            words = [line.split()[0] for line in handle if line.split()]
        for path in words:
            if path.startswith(("-", "+", "//", "#")) or not path.endswith(".sv") or path.endswith("_pkg.sv"):
                continue
            with open(path, encoding="utf-8") as handle:
                for number, text in enumerate((line.rstrip("\n") for line in handle), 1):
                    code = text.split("//", 1)[0]
                    kind = classify(code)
                    if kind and mutations(code, kind):
                        found[kind].append((unit, path, number, text))
    return found


# TABLE

def read_table(path):
    with open(path, encoding="utf-8") as handle:
        rows = [line.rstrip("\n").split("\t") for line in handle if line.strip() and not line.startswith("#")]
    return [dict(zip(COLUMNS, fields)) for fields in rows if fields[0] != "id"]


def main():
    parser = argparse.ArgumentParser(description="Draw RTL lines for mutants until a block has --count rows.")
    parser.add_argument("--table", required=True)
    parser.add_argument("--seed-file", required=True, help="fixed file that feeds shuf")
    parser.add_argument("--count", type=int, default=30, help="drawn rows of the block, half in control logic")
    parser.add_argument("--test", action="append", default=[], metavar="UNIT=TEST", help="catching test for a unit")
    parser.add_argument("--id-prefix", default="M", help="id prefix of the block, whose rows alone are counted")
    parser.add_argument("--unit-prefix", default="", help="put before each unit name, such as nhr-")
    parser.add_argument("lists", nargs="+", help="file lists of the units")
    args = parser.parse_args()
    missing = [path for path in args.lists + [args.seed_file] if not os.path.isfile(path)]
    if missing:
        sys.exit("mutants: missing " + " ".join(missing))
    tests = dict(item.split("=", 1) for item in args.test)
    rows = read_table(args.table) if os.path.exists(args.table) else []
    taken = {(row["file"], row["old"]) for row in rows}
    rows = [row for row in rows if row["id"].startswith(args.id_prefix)]

    # Each half is topped up from lines not yet in the table, by shuf fed from the seed file
    pools = candidates(args.lists, args.unit_prefix)
    drawn = []
    for kind, wanted in (("control", (args.count + 1) // 2), ("datapath", args.count // 2)):
        pool = [item for item in pools[kind] if (item[1], item[3]) not in taken]
        count = wanted - sum(row["kind"] == kind for row in rows)
        if count > 0 and pool:
            picks = subprocess.run(["shuf", "-i", f"0-{len(pool) - 1}", "-n", str(count),
                                    f"--random-source={args.seed_file}"], check=True, capture_output=True, text=True)
            drawn += [(kind, pool[int(word)]) for word in picks.stdout.split()]
    if len(rows) + len(drawn) < args.count:
        sys.exit(f"mutants: only {len(rows) + len(drawn)} lines to draw from, {args.count} asked")

    # The operator is the line's own choice among those that change it
    next_id = 1 + max([int(row["id"][len(args.id_prefix):]) for row in rows] or [0])
    new_table = not os.path.exists(args.table)
    with open(args.table, "a", encoding="utf-8") as handle:
        if new_table:
            handle.write(HEADER + "\n" + "\t".join(COLUMNS) + "\n")
        for number, (kind, (unit, path, line, text)) in enumerate(drawn, next_id):
            code = text.split("//", 1)[0]
            options = mutations(code, kind)
            digest = hashlib.sha256(f"{path}:{line}:{text}".encode()).digest()
            operator, new = options[int.from_bytes(digest[:4], "big") % len(options)]
            fields = [f"{args.id_prefix}{number:02d}", unit, kind, path, str(line), operator, text,
                      new + text[len(code):], tests.get(unit, "-")]
            handle.write("\t".join(fields) + "\n")
    print(f"mutants: added {len(drawn)} rows to {args.table}")


if __name__ == "__main__":
    main()
