#!/usr/bin/env python3
"""List the variables of the elaborated design that hold more than a number of bits.

Reads slang's AST dump, for example:
  python3 scripts/flist.py rtl/bt_l2.f rtl/lib/synth.f > files.f
  echo syn/macro_blackboxes.sv >> files.f
  slang -D SYNTHESIS --top bt_l2 -f files.f --ast-json ast.json -q
  syn/arrays.py ast.json
Wires are listed as well as registers, so each row still needs a look at the RTL. A type that
cannot be sized, such as a FIFO's type parameter, is listed with its name.
"""
import argparse
import glob
import json
import re
import sys


def strip(text):
    return re.sub(r"^\d+ ", "", text.strip())


def load_enum_widths():
    widths = {}
    for path in glob.glob("rtl/**/*.sv", recursive=True):
        with open(path) as handle:
            source = handle.read()
        pattern = r"typedef\s+enum\s+(?:logic|bit)\s*(?:\[(\d+):0\])?\s*\{[^}]*\}\s*(\w+)\s*;"
        for match in re.finditer(pattern, source, re.S):
            widths[match.group(2)] = int(match.group(1) or 0) + 1
    return widths


def collect_aliases(node, aliases):
    if isinstance(node, dict):
        if node.get("kind") == "TypeAlias":
            target = strip(node.get("target", ""))
            if not re.match(r"^[\w:.]*\b" + re.escape(node["name"]) + r"\b", target):
                aliases.setdefault(node["name"], target)
        for value in node.values():
            collect_aliases(value, aliases)
    elif isinstance(node, list):
        for value in node:
            collect_aliases(value, aliases)


def split_members(body):
    members, depth, current = [], 0, ""
    for char in body:
        depth += {"{": 1, "}": -1}.get(char, 0)
        if char == ";" and depth == 0:
            members.append(current)
            current = ""
        else:
            current += char
    return [member for member in members + [current] if member.strip()]


def dims(text):
    product = 1
    for high, low in re.findall(r"\[(\d+):(\d+)\]", text):
        product *= abs(int(high) - int(low)) + 1
    return product


def width(text, aliases, enums):
    text = strip(text)
    if text.startswith(("struct packed{", "union packed{")):
        depth = 0
        for index, char in enumerate(text):
            depth += {"{": 1, "}": -1}.get(char, 0)
            if char == "}" and depth == 0:
                break
        body, rest = text[text.index("{") + 1:index], text[index + 1:]
        members = [width(strip(member).rsplit(" ", 1)[0], aliases, enums)
                   for member in split_members(body)]
        combine = max if text.startswith("union") else sum
        return combine(members) * dims(rest)
    match = re.match(r"^([A-Za-z_][\w:.]*)(.*)$", text)
    if not match:
        raise ValueError(text)
    base, rest = match.group(1), match.group(2)
    short = base.split("::")[-1].split(".")[-1]
    if base in ("logic", "bit", "reg"):
        bits = 1
    elif base in ("int", "integer"):
        bits = 32
    elif base == "longint":
        bits = 64
    elif short in enums:
        bits = enums[short]
    elif short in aliases:
        bits = width(aliases[short], aliases, enums)
    else:
        raise ValueError(text)
    return bits * dims(rest)


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("ast")
    parser.add_argument("--min-bits", type=int, default=4096)
    args = parser.parse_args()
    with open(args.ast) as handle:
        design = json.load(handle)
    aliases = {}
    collect_aliases(design, aliases)
    enums = load_enum_widths()
    rows = set()

    def walk(node, path):
        if isinstance(node, dict):
            if node.get("kind") in ("Instance", "GenerateBlock"):
                path = f"{path}.{node.get('name', '?')}" if path else node.get("name", "?")
            if node.get("kind") == "Variable":
                text = node.get("type", "")
                try:
                    bits = width(text, aliases, enums)
                except ValueError:
                    rows.add((-1, path, node.get("name"), strip(text)))
                else:
                    if bits > args.min_bits:
                        rows.add((bits, path, node.get("name"), strip(text)))
            for value in node.values():
                walk(value, path)
        elif isinstance(node, list):
            for value in node:
                walk(value, path)

    walk(design, "")
    for bits, path, name, text in sorted(rows, key=lambda row: (-row[0], row[1], row[2])):
        size = "unsized" if bits < 0 else str(bits)
        print(f"{size:>8}  {path}.{name}  {text}")


main()
