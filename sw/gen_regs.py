#!/usr/bin/env python3
"""Write sw/cal_regs.h or sw/cal_nhr_regs.h from the register definitions in the RTL packages."""

import argparse
import re
import sys
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent
PKG = "rtl/pkg/cal_pkg.sv"
REGS_PKG = "rtl/regs/cal_regs_pkg.sv"
HEADER = "sw/cal_regs.h"
NHR_PKG = "rtl/nhr/cal_nhr_pkg.sv"
NHR_REGS_PKG = "rtl/nhr/regs/cal_nhr_regs_pkg.sv"
NHR_HEADER = "sw/cal_nhr_regs.h"
NHR_CMD_LAYOUTS = ("stage", "bucket", "path", "group")

LOCALPARAM = re.compile(
    r"localparam\s+(?:int\s+unsigned|int|logic\s*\[[^\]]*\])\s+(\w+)\s*=\s*([^;]+);"
)
ENUM = re.compile(r"typedef\s+enum\s+logic\s*\[([^\]]+)\]\s*\{([^}]*)\}\s*(\w+)\s*;", re.S)
STRUCT = re.compile(r"typedef\s+struct\s+packed\s*\{([^}]*)\}\s*(\w+)\s*;", re.S)
SV_NUMBER = re.compile(r"^(\d*)'([hdb])([0-9a-fA-F_]+)$")


def strip_comments(text):
    text = re.sub(r"/\*.*?\*/", "", text, flags=re.S)
    return re.sub(r"//[^\n]*", "", text)


def evaluate(expr, names):
    """Evaluate a constant expression of numbers, known names and + - * / ( )."""
    expr = re.sub(r"\b\w+::", "", expr.strip())
    number = SV_NUMBER.match(expr)
    if number:
        base = {"h": 16, "d": 10, "b": 2}[number.group(2)]
        return int(number.group(3).replace("_", ""), base)
    tokens = re.findall(r"\w+|\S", expr)
    python = []
    for token in tokens:
        if token in names:
            python.append(str(names[token]))
        elif re.fullmatch(r"\d+", token) or token in ("+", "-", "*", "(", ")"):
            python.append(token)
        elif token == "/":
            python.append("//")
        else:
            raise ValueError(f"cannot evaluate '{expr}'")
    return int(eval(" ".join(python), {"__builtins__": {}}))  # pylint: disable=eval-used


def read_params(text, names):
    """Names of the parameters that evaluate, and of those that do not."""
    params = []
    skipped = []
    for name, expr in LOCALPARAM.findall(text):
        try:
            names[name] = evaluate(expr, names)
        except ValueError:
            skipped.append(name)
            continue
        params.append(name)
    return params, skipped


def read_enums(text, names):
    enums = {}
    for width, body, type_name in ENUM.findall(text):
        msb = evaluate(width.split(":")[0], names)
        members = []
        for item in body.split(","):
            member, value = (part.strip() for part in item.split("="))
            members.append((member, evaluate(value, names)))
        enums[type_name] = (msb + 1, members)
    return enums


def read_struct(text, type_name, names, enums):
    """Fields of a packed struct as (name, lsb, width), first field at the top."""
    for body, name in STRUCT.findall(text):
        if name != type_name:
            continue
        fields = []
        for line in body.split(";"):
            line = line.strip()
            if not line:
                continue
            match = re.fullmatch(r"(\w+)\s*(?:\[([^\]]+):([^\]]+)\])?\s+(\w+)", line)
            if not match:
                raise ValueError(f"cannot read field '{line}' of {type_name}")
            kind, msb, lsb, field = match.groups()
            if kind in enums:
                width = enums[kind][0]
            elif msb is not None:
                width = evaluate(msb, names) - evaluate(lsb, names) + 1
            else:
                width = 1
            fields.append((field, width))
        total = sum(width for _, width in fields)
        placed = []
        for field, width in fields:
            total -= width
            placed.append((field, total, width))
        return placed
    raise ValueError(f"struct {type_name} not found")


def read_fields(text, type_name, names, enums):
    """Fields of a packed struct as (name, lsb, width), nested structs and packed arrays opened."""
    for body, name in STRUCT.findall(text):
        if name != type_name:
            continue
        fields = []
        for line in body.split(";"):
            line = line.strip()
            if not line:
                continue
            match = re.fullmatch(r"(\w+)\s*((?:\[[^\]]+\]\s*)*)\s+(\w+)", line)
            if not match:
                raise ValueError(f"cannot read field '{line}' of {type_name}")
            kind, dims, field = match.groups()
            ranges = [
                evaluate(msb, names) - evaluate(lsb, names) + 1
                for msb, lsb in re.findall(r"\[([^\]:]+):([^\]]+)\]", dims)
            ]
            if kind in enums:
                inner = [("", 0, enums[kind][0])]
            elif kind == "logic":
                inner = [("", 0, ranges.pop() if ranges else 1)]
            else:
                inner = read_fields(text, kind, names, enums)
            inner_w = sum(width for _, _, width in inner)
            count = ranges[0] if ranges else 1
            fields.append((field, count, inner, inner_w))
        total = sum(count * inner_w for _, count, _, inner_w in fields)
        placed = []
        for field, count, inner, inner_w in fields:
            total -= count * inner_w
            for entry in range(count):
                label = f"{field}{entry}" if count > 1 else field
                for sub, sub_lsb, width in inner:
                    full = f"{label}_{sub}" if sub else label
                    placed.append((full, total + entry * inner_w + sub_lsb, width))
        return placed
    raise ValueError(f"struct {type_name} not found")


def define(name, value, width=None):
    text = f"0x{value:0{width}X}u" if width else f"{value}u"
    return f"#define {name:<40} {text}"


def generate_engine():
    names = {}
    pkg = strip_comments((ROOT / PKG).read_text())
    regs_pkg = strip_comments((ROOT / REGS_PKG).read_text())
    pkg_params, pkg_skipped = read_params(pkg, names)
    regs_params, regs_skipped = read_params(regs_pkg, names)
    lost = [name for name in pkg_skipped if name.startswith(("REG_", "ERR_", "CNT_"))] + regs_skipped
    if lost:
        raise ValueError(f"cannot evaluate {', '.join(lost)}")
    enums = read_enums(pkg, names)
    cmd_fields = read_struct(pkg, "cal_cmd_t", names, enums)

    out = [
        f"/* Generated by sw/gen_regs.py from {PKG} and {REGS_PKG}. Do not edit. */",
        "#ifndef CAL_REGS_H",
        "#define CAL_REGS_H",
        "",
        "/* Register byte offsets */",
    ]
    for name in pkg_params:
        if name.startswith("REG_"):
            out.append(define(f"CAL_{name}", names[name], 3))
    out.append(define("CAL_ID_VALUE", names["ID_VALUE"], 8))
    out.append(define("CAL_NUM_COUNTERS", names["NUM_COUNTERS"]))

    out += ["", "/* Register fields */"]
    for name in regs_params:
        if not name.startswith("AXI_"):
            out.append(define(f"CAL_{name}", names[name]))

    out += ["", "/* Reset values */"]
    for name in ("ETYPE_MPLS_DEFAULT", "TAG_TYPE0_DEFAULT", "TAG_TYPE1_DEFAULT", "PIPE_TTL_DEFAULT"):
        out.append(define(f"CAL_{name}", names[name], 4))

    out += ["", "/* ERR_FLAGS bits */"]
    for name in pkg_params:
        if name.startswith("ERR_"):
            out.append(define(f"CAL_{name}", names[name]))

    out += ["", "/* Counter indices */"]
    for name in pkg_params:
        if name.startswith("CNT_"):
            out.append(define(f"CAL_{name}", names[name]))

    for type_name, title in (
        ("cal_cause_e", "Cause codes, also counter indices 1 to 13"),
        ("cal_cmd_op_e", "Command opcodes"),
        ("cal_op_e", "Slot operations"),
        ("cal_txn_state_e", "LAST_STATE values"),
    ):
        out += ["", f"/* {title} */"]
        for member, value in enums[type_name][1]:
            out.append(define(f"CAL_{member}", value))

    out += ["", "/* Command fields: lowest bit of the 128-bit command (CMD0 bit 0 is 0), width */"]
    for field, lsb, width in cmd_fields:
        upper = field.upper()
        out.append(define(f"CAL_CMD_{upper}_LSB", lsb))
        out.append(define(f"CAL_CMD_{upper}_WIDTH", width))

    defined = [line.split()[1] for line in out if line.startswith("#define ")]
    repeated = sorted({name for name in defined if defined.count(name) > 1})
    if repeated:
        raise ValueError(f"names defined twice: {', '.join(repeated)}")

    out += ["", "#endif", ""]
    return "\n".join(out)


def check_unique(out):
    defined = [line.split()[1] for line in out if line.startswith("#define ")]
    repeated = sorted({name for name in defined if defined.count(name) > 1})
    if repeated:
        raise ValueError(f"names defined twice: {', '.join(repeated)}")


def nhr_name(name):
    """Header name of a resolver constant: the package's leading N becomes CAL_NHR_."""
    return "CAL_NHR_" + (name[1:] if name.startswith("N") else name)


def generate_nhr():
    names = {}
    pkg = strip_comments((ROOT / PKG).read_text())
    regs_pkg = strip_comments((ROOT / REGS_PKG).read_text())
    nhr_pkg = strip_comments((ROOT / NHR_PKG).read_text())
    nhr_regs_pkg = strip_comments((ROOT / NHR_REGS_PKG).read_text())
    read_params(pkg, names)
    read_params(regs_pkg, names)
    nhr_params, nhr_skipped = read_params(nhr_pkg, names)
    field_params, field_skipped = read_params(nhr_regs_pkg, names)
    lost = [
        name for name in nhr_skipped if name.startswith(("NREG_", "NERR_", "NCNT_", "NHR_ID"))
    ] + field_skipped
    if lost:
        raise ValueError(f"cannot evaluate {', '.join(lost)}")
    enums = read_enums(pkg, names)
    enums.update(read_enums(nhr_pkg, names))

    out = [
        f"/* Generated by sw/gen_regs.py from {NHR_PKG} and {NHR_REGS_PKG}. Do not edit. */",
        "#ifndef CAL_NHR_REGS_H",
        "#define CAL_NHR_REGS_H",
        "",
        "/* Register byte offsets */",
    ]
    for name in nhr_params:
        if name.startswith("NREG_"):
            out.append(define(nhr_name(name), names[name], 3))
    out.append(define("CAL_NHR_ID_VALUE", names["NHR_ID_VALUE"], 8))
    for name in ("NHR_COUNTERS", "PROT_WINDOWS", "GROUPS", "PROT_LANES"):
        out.append(define(f"CAL_NHR_{name.removeprefix('NHR_')}", names[name]))

    out += ["", "/* Register fields */"]
    for name in field_params:
        if not name.endswith("_DEFAULT"):
            out.append(define(nhr_name(name), names[name]))

    out += ["", "/* Reset values */"]
    for name in field_params:
        if name.endswith("_DEFAULT"):
            out.append(define(nhr_name(name), names[name], 4))

    out += ["", "/* HASH_FIELDS bits */"]
    for name in nhr_params:
        if name.startswith("HF_"):
            out.append(define(f"CAL_NHR_{name}", names[name]))

    out += ["", "/* ERR_FLAGS bits */"]
    for name in nhr_params:
        if name.startswith("NERR_"):
            out.append(define(nhr_name(name), names[name]))

    out += ["", "/* Counter indices, 1 to 6 are the cause codes */"]
    for name in nhr_params:
        if name.startswith("NCNT_"):
            out.append(define(nhr_name(name), names[name]))

    for type_name, title, prefix in (
        ("nhr_cause_e", "Cause codes", ""),
        ("nhr_cmd_op_e", "Command opcodes", ""),
        ("nhr_slot_type_e", "Slot types", "CAL_NHR_"),
        ("cal_txn_state_e", "LAST_STATE values", "CAL_NHR_"),
    ):
        out += ["", f"/* {title} */"]
        for member, value in enums[type_name][1]:
            out.append(define(f"{prefix}{member}" if prefix else nhr_name(member), value))

    out += ["", "/* Command fields: lowest bit of the 128-bit command (CMD0 bit 0 is 0), width */"]
    opcode_done = False
    for layout in NHR_CMD_LAYOUTS:
        for field, lsb, width in read_fields(nhr_pkg, f"nhr_cmd_{layout}_t", names, enums):
            if field.startswith("reserved"):
                continue
            if field == "opcode":
                if opcode_done:
                    continue
                opcode_done = True
                upper = "CMD_OPCODE"
            else:
                upper = f"{layout}_{field}".upper()
            out.append(define(f"CAL_NHR_{upper}_LSB", lsb))
            out.append(define(f"CAL_NHR_{upper}_WIDTH", width))

    check_unique(out)
    out += ["", "#endif", ""]
    return "\n".join(out)


GENERATORS = {"engine": (generate_engine, HEADER), "nhr": (generate_nhr, NHR_HEADER)}


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument(
        "--block", choices=sorted(GENERATORS), default="engine", help="register block, engine by default"
    )
    parser.add_argument("--out", help=f"header to write, {HEADER} or {NHR_HEADER} by default")
    args = parser.parse_args()
    generator, header = GENERATORS[args.block]
    if args.out is None:
        args.out = str(ROOT / header)
    try:
        text = generator()
    except ValueError as error:
        sys.exit(f"gen_regs: {error}")
    Path(args.out).write_text(text)
    return 0


if __name__ == "__main__":
    sys.exit(main())
