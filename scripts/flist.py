#!/usr/bin/env python3
"""Flatten Verilog file lists into one list with each file once."""
import os
import sys


def expand(path, out, seen, stack):
    if path in stack:
        sys.exit(f"flist: {path} includes itself")
    if not os.path.isfile(path):
        sys.exit(f"flist: missing file list {path}")
    base = os.path.dirname(path)
    with open(path) as handle:
        for number, raw in enumerate(handle, 1):
            line = raw.split("//")[0].strip()
            if not line or line.startswith("#"):
                continue
            words = line.split()
            if words[0] in ("-f", "-F") and len(words) == 2:
                child = words[1] if words[0] == "-f" else os.path.join(base, words[1])
                expand(os.path.normpath(child), out, seen, stack + [path])
            elif len(words) == 1 and words[0].startswith(("+incdir+", "+define+")):
                item = words[0]
            elif len(words) == 1 and words[0].endswith((".sv", ".v", ".svh", ".vh")):
                item = os.path.normpath(words[0])
                if not os.path.isfile(item):
                    sys.exit(f"flist: {path}:{number}: missing source {item}")
            else:
                sys.exit(f"flist: {path}:{number}: cannot parse '{line}'")
            if words[0] not in ("-f", "-F") and item not in seen:
                seen.add(item)
                out.append(item)


def main():
    out, seen = [], set()
    for path in sys.argv[1:]:
        expand(os.path.normpath(path), out, seen, [])
    if not out:
        sys.exit("flist: no sources")
    print("\n".join(out))


main()
