#!/usr/bin/env python3
"""Writes a copy of a netlist in which one output port of the top is cut from its driver and left
unknown. The logic inside is unchanged: cells that drove or read the port use an internal net."""
import argparse
import re
import sys


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("netlist")
    parser.add_argument("copy")
    parser.add_argument("--top", required=True)
    parser.add_argument("--port", required=True, help="a one-bit output port of the top")
    args = parser.parse_args()

    with open(args.netlist, encoding="utf-8") as handle:
        text = handle.read()

    header = re.search(r"^module\s+" + re.escape(args.top) + r"\s*\(", text, re.MULTILINE)
    if not header:
        sys.exit(f"plant_x: no module {args.top} in {args.netlist}")
    body_start = text.index(";", header.end()) + 1
    body_end = text.find("\nendmodule", body_start)
    if body_end < 0:
        sys.exit(f"plant_x: module {args.top} has no end")
    body = text[body_start:body_end]

    port = re.escape(args.port)
    declaration = re.compile(r"^(\s*)output\s+" + port + r"\s*;", re.MULTILINE)
    if len(declaration.findall(body)) != 1:
        sys.exit(f"plant_x: {args.port} is not declared once as a one-bit output of {args.top}")

    # Every pin or assign that names the port moves to the internal net
    inner = args.port + "_cut"
    connection = re.compile(r"(?<![\w$\\.\[])" + port + r"(?![\w$\[])")
    lines = []
    moved = 0
    for line in body.split("\n"):
        if declaration.match(line):
            indent = declaration.match(line).group(1)
            lines.append(line)
            lines.append(f"{indent}wire {inner};")
            lines.append(f"{indent}assign {args.port} = 1'bx;")
            continue
        if re.match(r"\s*(wire|input|output)\b", line):
            lines.append(line)
            continue
        line, count = connection.subn(inner, line)
        moved += count
        lines.append(line)
    if moved == 0:
        sys.exit(f"plant_x: nothing in {args.top} drives {args.port}")

    with open(args.copy, "w", encoding="utf-8") as handle:
        handle.write(text[:body_start] + "\n".join(lines) + text[body_end:])
    print(f"plant_x: {args.port} cut from its driver ({moved} connections moved) in {args.copy}")


if __name__ == "__main__":
    main()
