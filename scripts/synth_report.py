#!/usr/bin/env python3
"""Summarize make synth: cell count, area, setup and hold slack, and the worst setup paths by unit.

Fails on a missing report, a missing section or a line it cannot parse.
"""
import argparse
import os
import re
import sys
from collections import OrderedDict

NUMBER = r"-?\d+(?:\.\d+)?"
CLOCK_LINES = (
    "clock network delay (ideal)",
    "clock network delay (propagated)",
    "clock reconvergence pessimism",
    "input external delay",
    "output external delay",
    "library setup time",
    "library hold time",
    "data arrival time",
    "data required time",
)


def fail(message):
    sys.exit(f"synth_report: {message}")


def read(path):
    if not os.path.isfile(path):
        fail(f"missing report {path}")
    with open(path) as handle:
        return handle.read()


def parse_stat(path):
    text = read(path)
    cells = None
    area = None
    for line in text.splitlines():
        match = re.match(r"^\s*(\d+)\s+" + NUMBER + r"\s+cells\s*$", line)
        if match and cells is None:
            cells = int(match.group(1))
        match = re.match(r"^\s*Number of cells:\s+(\d+)\s*$", line)
        if match and cells is None:
            cells = int(match.group(1))
        match = re.match(r"^\s*Chip area for (?:top )?module '\\?bt_l2':\s+(" + NUMBER + r")", line)
        if match:
            area = float(match.group(1))
    if cells is None:
        fail(f"no cell count in {path}")
    if area is None:
        fail(f"no chip area for bt_l2 in {path}")
    return cells, area


def parse_value(path, pattern):
    text = read(path).strip()
    match = re.fullmatch(pattern + r"\s+(" + NUMBER + r")", text)
    if not match:
        fail(f"cannot parse {path}: '{text}'")
    return float(match.group(1))


def unit_of(name):
    # Flattened names keep the instance path, joined by dots. Instances are named u_*, so
    # generate scopes and the final register name drop out.
    parts = [part for part in re.split(r"\.", name) if part.startswith("u_")]
    if not parts:
        return "bt_l2"
    return "/".join(re.sub(r"\[\d+\]$", "", part) for part in parts[:2])


def instance_of(pin):
    return pin.rsplit("/", 1)[0] if "/" in pin else None


def parse_paths(path):
    text = read(path)
    if "No paths found" in text:
        fail(f"{path} holds no paths")
    paths = []
    current = None
    section = None
    for number, line in enumerate(text.splitlines(), 1):
        stripped = line.strip()
        where = f"{path}:{number}"
        if not stripped or re.fullmatch(r"-+", stripped):
            continue
        match = re.match(r"^Startpoint: (\S+) \((.*)\)$", stripped)
        if match:
            current = {"start": match.group(1), "start_kind": match.group(2), "instances": [],
                       "end": None, "slack": None, "group": None}
            paths.append(current)
            section = "header"
            continue
        if current is None:
            fail(f"{where}: line before the first path: '{stripped}'")
        match = re.match(r"^Endpoint: (\S+) \((.*)\)$", stripped)
        if match:
            current["end"] = match.group(1)
            current["end_kind"] = match.group(2)
            continue
        match = re.match(r"^Path Group: (\S+)$", stripped)
        if match:
            current["group"] = match.group(1)
            continue
        if re.match(r"^Path Type: (max|min)$", stripped):
            continue
        if re.match(r"^Corner: \S+$", stripped):
            continue
        if stripped.split() == ["Fanout", "Cap", "Slew", "Delay", "Time", "Description"]:
            section = "arrival"
            continue
        match = re.match(r"^(" + NUMBER + r")\s+slack \((MET|VIOLATED)\)$", stripped)
        if match:
            current["slack"] = float(match.group(1))
            section = "done"
            continue
        match = re.match(r"^((?:" + NUMBER + r"\s+){0,5})([\^v]\s+)?(.*)$", stripped)
        description = match.group(3) if match else ""
        if description in CLOCK_LINES or re.fullmatch(r"clock \S+ \((rise|fall) edge\)", description):
            if description == "data arrival time" and section == "arrival":
                section = "required"
            continue
        pin = re.fullmatch(r"(\S+) \((\S+)\)", description)
        if pin and match.group(1):
            if section == "arrival" and pin.group(2) not in ("in", "out"):
                instance = instance_of(pin.group(1))
                if instance and instance not in current["instances"]:
                    current["instances"].append(instance)
            continue
        fail(f"{where}: cannot parse '{stripped}'")
    for item in paths:
        if item["end"] is None or item["slack"] is None:
            fail(f"{path}: path from {item['start']} has no endpoint or slack")
        inner = [name for name in item["instances"]
                 if name not in (instance_of(item["start"]) or item["start"],
                                 instance_of(item["end"]) or item["end"])]
        item["depth"] = len(inner)
    if not paths:
        fail(f"{path} holds no paths")
    return paths


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--stat", required=True, help="Yosys synth_stat.txt of the flow")
    parser.add_argument("--sta", required=True, help="folder with the OpenSTA reports")
    parser.add_argument("--time", help="/usr/bin/time -v output of the flow run")
    args = parser.parse_args()

    cells, area = parse_stat(args.stat)
    setup_wns = parse_value(os.path.join(args.sta, "setup_wns.txt"), r"worst slack max")
    setup_tns = parse_value(os.path.join(args.sta, "setup_tns.txt"), r"tns max")
    hold_wns = parse_value(os.path.join(args.sta, "hold_wns.txt"), r"worst slack min")
    hold_tns = parse_value(os.path.join(args.sta, "hold_tns.txt"), r"tns min")
    paths = parse_paths(os.path.join(args.sta, "setup_paths.txt"))
    parse_paths(os.path.join(args.sta, "hold_paths.txt"))

    print("bt_l2 synthesis, ASAP7, clock 2083 ps, setup at WC, hold at BC, no wires")
    print(f"cells                  {cells}")
    print(f"area (um2)             {area:.1f}")
    print(f"setup WNS (ps)         {setup_wns:.1f}")
    print(f"setup TNS (ps)         {setup_tns:.1f}")
    print(f"hold WNS (ps)          {hold_wns:.1f}")
    print(f"hold TNS (ps)          {hold_tns:.1f}")
    if args.time:
        text = read(args.time)
        wall = re.search(r"Elapsed \(wall clock\) time \(h:mm:ss or m:ss\): (\S+)", text)
        peak = re.search(r"Maximum resident set size \(kbytes\): (\d+)", text)
        if not wall or not peak:
            fail(f"cannot parse {args.time}")
        print(f"flow wall time         {wall.group(1)}")
        print(f"flow peak memory (MB)  {int(peak.group(1)) // 1024}")

    groups = OrderedDict()
    for item in sorted(paths, key=lambda entry: entry["slack"]):
        unit = "port" if "port" in item["end_kind"] else unit_of(item["end"])
        groups.setdefault(unit, []).append(item)
    print()
    print(f"{len(paths)} worst setup paths, one per endpoint, grouped by the endpoint's unit")
    for unit, items in groups.items():
        print()
        print(f"{unit}")
        for item in items:
            start_unit = "port" if "port" in item["start_kind"] else unit_of(item["start"])
            print(f"  slack {item['slack']:8.1f}  depth {item['depth']:3d}  "
                  f"from {item['start']} ({start_unit})")
            print(f"  {'':30s}to   {item['end']}")


main()
