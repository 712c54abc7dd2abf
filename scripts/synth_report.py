#!/usr/bin/env python3
"""Summarize make synth: cells, area, slack as synthesized and after buffering, and paths by unit.

Fails on a missing report, a missing section or a line it cannot parse.
"""
import argparse
import os
import re
import sys
from collections import OrderedDict

NUMBER = r"-?\d+(?:\.\d+)?(?:[eE][-+]?\d+)?"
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
BANK_INSTANCE = re.compile(r"^g_bank\[(\d+)\]\.u_bank$")
SHOWN = 20
# Units of bt_l2 that the report must find, as instance names below the top.
TOP_UNITS = ["u_ingress", "u_bank", "u_place", "u_axi", "u_regs", "u_pwr", "u_maint"]


def fail(message):
    sys.exit(f"synth_report: {message}")


def read(path):
    if not os.path.isfile(path):
        fail(f"missing report {path}")
    with open(path) as handle:
        return handle.read()


# CELLS AND AREA
def section_figures(lines, name):
    cells = None
    area = None
    for line in lines:
        match = re.match(r"^\s*(\d+)\s+" + NUMBER + r"\s+cells\s*$", line)
        if match and cells is None:
            cells = int(match.group(1))
        match = re.match(r"^\s*Number of cells:\s+(\d+)\s*$", line)
        if match and cells is None:
            cells = int(match.group(1))
        match = re.match(r"^\s*Chip area for (?:top )?module '\\?" + re.escape(name) + r"':\s+(" + NUMBER + r")",
                         line)
        if match:
            area = float(match.group(1))
    return cells, area


def parse_stat(path, top):
    """Cells and area of the whole design, and the local figures of every kept module."""
    text = read(path)
    sections = OrderedDict()
    name = None
    for line in text.splitlines():
        match = re.match(r"^=== \\?(.+) ===$", line.strip())
        if match:
            name = match.group(1)
            sections[name] = []
        elif name is not None:
            sections[name].append(line)
    modules = OrderedDict()
    for name, lines in sections.items():
        if name == "design hierarchy":
            continue
        cells, area = section_figures(lines, name)
        if area is None:
            fail(f"no chip area for {name} in {path}")
        # A module that holds nothing but submodules has no cells line.
        modules[name] = (cells or 0, area)
    if top not in modules:
        fail(f"no section for {top} in {path}")
    instances = OrderedDict()
    if "design hierarchy" in sections:
        lines = sections["design hierarchy"]
        cells, area = section_figures(lines, top)
        # The totals end with the submodule instances, one line per module below "submodules".
        listing = False
        for line in lines:
            if re.match(r"^\s*\d+\s+" + NUMBER + r"\s+submodules\s*$", line):
                listing = True
                continue
            match = re.match(r"^\s*(\d+)\s+" + NUMBER + r"\s+\\?(\S+)\s*$", line)
            if listing and match and match.group(2) in modules:
                instances[match.group(2)] = int(match.group(1))
            elif listing:
                listing = False
    else:
        cells, area = modules[top]
    if cells is None:
        fail(f"no cell count in {path}")
    if area is None:
        fail(f"no chip area for {top} in {path}")
    return cells, area, modules, instances


def parse_value(path, pattern):
    text = read(path).strip()
    match = re.fullmatch(pattern + r"\s+(" + NUMBER + r")", text)
    if not match:
        fail(f"cannot parse {path}: '{text}'")
    return float(match.group(1))


# NAMES
def split_pin(name):
    """Bank number (None outside the banks) and the name below the bank instance."""
    name = name.replace("\\", "")
    parts = name.split("/")
    match = BANK_INSTANCE.match(parts[0])
    if match and len(parts) > 1:
        return int(match.group(1)), "/".join(parts[1:])
    return None, name


def unit_of(name):
    # Instances are named u_*, so generate scopes and register names drop out. Flattened names
    # are joined by dots and kept hierarchy by slashes.
    bank, inner = split_pin(name)
    parts = [part for part in re.split(r"[./]", inner) if part.startswith("u_")]
    parts = [re.sub(r"\[\d+\]$", "", part) for part in parts[:2]]
    if bank is not None:
        return "/".join(["bank"] + parts[:1] + parts[1:2])
    return "/".join(parts) if parts else "top"


def folded(name):
    bank, inner = split_pin(name)
    return name.replace("\\", "") if bank is None else "g_bank[*].u_bank/" + inner


def instance_of(pin):
    return pin.rsplit("/", 1)[0] if "/" in pin else None


# CELLS BY UNIT
def parse_hierarchy(path):
    """Cells and area by unit from buffered.tcl's hierarchy.txt, keyed by the u_ instance path."""
    units = OrderedDict()
    for number, line in enumerate(read(path).splitlines(), 1):
        words = line.split()
        if len(words) != 3:
            fail(f"{path}:{number}: cannot parse '{line}'")
        name = words[0].replace("\\", "")
        try:
            cells, area = int(words[1]), float(words[2])
        except ValueError:
            fail(f"{path}:{number}: cannot parse '{line}'")
        bank = None
        parts = []
        for part in ([] if name == "." else name.split("/")):
            match = re.fullmatch(r"g_bank\[(\d+)\]", part)
            if match:
                bank = int(match.group(1))
            elif part.startswith("u_"):
                parts.append(re.sub(r"\[\d+\]$", "", part))
        for depth in range(0, 4):
            key = tuple(parts[:depth])
            if depth and len(parts) < depth:
                break
            total = units.setdefault(key, [0, 0.0, set()])
            total[0] += cells
            total[1] += area
            if bank is not None:
                total[2].add(bank)
    if () not in units:
        fail(f"{path} holds no cells")
    return units


def print_units(units, top):
    total_cells, total_area, _ = units[()]
    print()
    print(f"cells and area by unit, before buffering (of {total_cells} cells and {total_area:.1f} um2)")
    if top == "bt_l2":
        missing = [name for name in TOP_UNITS if (name,) not in units]
        if missing:
            fail(f"no cells under {', '.join(missing)} in the hierarchy report")
    for key, (cells, area, banks) in sorted(units.items(), key=lambda item: item[0]):
        if not key or len(key) > 3:
            continue
        if len(key) == 3 and key[:2] != ("u_bank", "u_pipe"):
            continue
        copies = f"  ({len(banks)} banks)" if key[0] == "u_bank" and banks else ""
        label = "  " * (len(key) - 1) + "/".join(key)
        print(f"  {label:44s} {cells:9d} cells {area:12.1f} um2  {100 * area / total_area:5.1f}%{copies}")
    # A flattened body names its registers and macros after their sub-unit, but most of its
    # logic after the body alone, so that logic is shown on a line of its own.
    for key, (cells, area, banks) in units.items():
        if len(key) != 1:
            continue
        named = sum(value[0] for child, value in units.items()
                    if len(child) == 2 and child[0] == key[0])
        if named and cells - named > cells // 10:
            print(f"  {key[0]}: {cells - named} of {cells} cells are its own logic or logic of flattened sub-units")
    outside = total_cells - sum(cells for key, (cells, _, _) in units.items() if len(key) == 1)
    print(f"  {'top level outside the units':44s} {outside:9d} cells")


# PATHS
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
        start_bank = None if "port" in item["start_kind"] else split_pin(item["start"])[0]
        end_bank = None if "port" in item["end_kind"] else split_pin(item["end"])[0]
        item["inside_bank"] = start_bank is not None and start_bank == end_bank
        item["start_unit"] = "port" if "port" in item["start_kind"] else unit_of(item["start"])
        item["end_unit"] = "port" if "port" in item["end_kind"] else unit_of(item["end"])
    if not paths:
        fail(f"{path} holds no paths")
    return paths


def fold_banks(paths):
    """One entry per path inside a bank, whichever of the four banks it was found in."""
    kept = OrderedDict()
    for item in sorted(paths, key=lambda entry: entry["slack"]):
        if item["inside_bank"]:
            key = (folded(item["start"]), folded(item["end"]))
            if key in kept:
                kept[key]["copies"] += 1
                continue
            item = dict(item, start=key[0], end=key[1], copies=1)
        else:
            key = (item["start"], item["end"])
        kept.setdefault(key, dict(item, copies=item.get("copies", 1)))
    return list(kept.values())


def parse_endpoints(path):
    """Violating setup endpoints from report_checks -format end."""
    text = read(path)
    endpoints = []
    header = False
    for number, line in enumerate(text.splitlines(), 1):
        stripped = line.strip()
        if (not stripped or re.fullmatch(r"-+", stripped) or stripped == "No paths found."
                or re.match(r"^max_delay/setup group \S+$", stripped)
                or stripped.split() == ["Required", "Actual"]):
            continue
        if stripped.split() == ["Endpoint", "Delay", "Delay", "Slack"]:
            header = True
            continue
        match = re.fullmatch(r"(\S+) \((\S+)\)\s+(" + NUMBER + r")\s+(" + NUMBER + r")\s+(" + NUMBER +
                             r") \((MET|VIOLATED)\)", stripped)
        if not match or not header:
            fail(f"{path}:{number}: cannot parse '{stripped}'")
        kind = match.group(2)
        unit = "port" if kind == "output" else unit_of(match.group(1))
        endpoints.append((unit, float(match.group(5)), match.group(1)))
    return endpoints


# MACRO INPUTS
def ram_of(pin):
    """The RAM wrapper instance of a macro input pin, folded over the banks, and the pin's name."""
    instance, name = pin.replace("\\", "").rsplit("/", 1)
    parts = re.split(r"([./])", instance)
    for index in range(0, len(parts), 2):
        if re.match(r"g_(macros|group|row)\b", parts[index]):
            instance = "".join(parts[:max(index - 1, 1)])
            break
    return folded(instance), re.sub(r"\[\d+\]$", "", name)


def print_macro_inputs(sta):
    counts = read(os.path.join(sta, "buffered_macro_pins.txt"))
    macros = re.search(r"^macros (\d+)$", counts, re.M)
    pins = re.search(r"^macro input pins (\d+)$", counts, re.M)
    margin = re.search(r"^margin (" + NUMBER + r")$", counts, re.M)
    if not macros or not pins or not margin:
        fail(f"cannot parse {os.path.join(sta, 'buffered_macro_pins.txt')}")
    endpoints = parse_endpoints(os.path.join(sta, "buffered_macro_endpoints.txt"))
    groups = OrderedDict()
    for _, slack, pin in sorted(endpoints, key=lambda entry: entry[1]):
        key = ram_of(pin)
        count, worst = groups.get(key, (0, slack))
        groups[key] = (count + 1, min(worst, slack))
    print()
    print(f"macro inputs with less than {float(margin.group(1)):.0f} ps of setup slack after repair_design "
          f"({len(endpoints)} of {pins.group(1)} input pins of {macros.group(1)} macros, bank pins summed over the "
          f"four banks)")
    for (ram, name), (count, worst) in groups.items():
        print(f"  {ram + '/' + name:70s} {count:6d} pins  worst {worst:8.1f}")
    if not groups:
        print("  none")


def print_paths(items):
    groups = OrderedDict()
    for item in items:
        groups.setdefault(item["end_unit"], []).append(item)
    for unit, members in groups.items():
        print()
        print(f"{unit}")
        for item in members:
            copies = f"  (found {item['copies']} times over the four banks)" if item["inside_bank"] else ""
            print(f"  slack {item['slack']:8.1f}  depth {item['depth']:3d}  "
                  f"from {item['start']} ({item['start_unit']}){copies}")
            print(f"  {'':30s}to   {item['end']}")


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--top", default="bt_l2")
    parser.add_argument("--stat", required=True, help="Yosys synth_stat.txt of the flow")
    parser.add_argument("--sta", required=True, help="folder with the OpenSTA reports")
    parser.add_argument("--time", help="/usr/bin/time -v output of the flow run")
    args = parser.parse_args()

    cells, area, modules, instances = parse_stat(args.stat, args.top)
    setup_wns = parse_value(os.path.join(args.sta, "setup_wns.txt"), r"worst slack max")
    setup_tns = parse_value(os.path.join(args.sta, "setup_tns.txt"), r"tns max")
    hold_wns = parse_value(os.path.join(args.sta, "hold_wns.txt"), r"worst slack min")
    hold_tns = parse_value(os.path.join(args.sta, "hold_tns.txt"), r"tns min")
    paths = parse_paths(os.path.join(args.sta, "setup_paths.txt"))
    parse_paths(os.path.join(args.sta, "hold_paths.txt"))
    endpoints = parse_endpoints(os.path.join(args.sta, "setup_endpoints.txt"))

    buffered_setup_wns = parse_value(os.path.join(args.sta, "buffered_setup_wns.txt"), r"worst slack max")
    buffered_setup_tns = parse_value(os.path.join(args.sta, "buffered_setup_tns.txt"), r"tns max")
    buffered_hold_wns = parse_value(os.path.join(args.sta, "buffered_hold_wns.txt"), r"worst slack min")
    buffered_hold_tns = parse_value(os.path.join(args.sta, "buffered_hold_tns.txt"), r"tns min")
    buffered_paths = parse_paths(os.path.join(args.sta, "buffered_setup_paths.txt"))
    parse_paths(os.path.join(args.sta, "buffered_hold_paths.txt"))
    buffered_endpoints = parse_endpoints(os.path.join(args.sta, "buffered_setup_endpoints.txt"))
    counts = read(os.path.join(args.sta, "buffered_cells.txt"))
    before = re.search(r"^cells before (\d+)$", counts, re.M)
    after = re.search(r"^cells after (\d+)$", counts, re.M)
    if not before or not after:
        fail(f"cannot parse {os.path.join(args.sta, 'buffered_cells.txt')}")
    hierarchy = parse_hierarchy(os.path.join(args.sta, "hierarchy.txt"))

    print(f"{args.top} synthesis, ASAP7, clock 2083 ps, setup at WC, hold at BC, no wires")
    print(f"cells                  {cells}")
    print(f"area (um2)             {area:.1f}")
    for name, count in instances.items():
        local_cells, local_area = modules[name]
        print(f"  {name} x{count:<14d}  {local_cells} cells and {local_area:.1f} um2 each")
    if instances:
        local_cells, local_area = modules[args.top]
        print(f"  {args.top} outside them  {local_cells} cells and {local_area:.1f} um2")
    print(f"setup WNS (ps)         {setup_wns:.1f}")
    print(f"setup TNS (ps)         {setup_tns:.1f}")
    print(f"setup violators        {len(endpoints)} endpoints")
    print(f"hold WNS (ps)          {hold_wns:.1f}")
    print(f"hold TNS (ps)          {hold_tns:.1f}")
    print(f"after repair_design    {int(after.group(1)) - int(before.group(1))} cells added to {before.group(1)}")
    print(f"  setup WNS (ps)       {buffered_setup_wns:.1f}")
    print(f"  setup TNS (ps)       {buffered_setup_tns:.1f}")
    print(f"  setup violators      {len(buffered_endpoints)} endpoints")
    print(f"  hold WNS (ps)        {buffered_hold_wns:.1f}")
    print(f"  hold TNS (ps)        {buffered_hold_tns:.1f}")
    if args.time:
        text = read(args.time)
        wall = re.search(r"Elapsed \(wall clock\) time \(h:mm:ss or m:ss\): (\S+)", text)
        peak = re.search(r"Maximum resident set size \(kbytes\): (\d+)", text)
        if not wall or not peak:
            fail(f"cannot parse {args.time}")
        print(f"flow wall time         {wall.group(1)}")
        print(f"flow peak memory (MB)  {int(peak.group(1)) // 1024}")

    print_units(hierarchy, args.top)

    for title, chosen in (("as synthesized", endpoints), ("after repair_design", buffered_endpoints)):
        print_endpoints(title, chosen)

    print_macro_inputs(args.sta)

    for title, chosen in (("as synthesized", paths), ("after repair_design", buffered_paths)):
        print_worst(title, chosen)

    # Hold is repaired in layout, so only setup after repair_design decides.
    print()
    if buffered_setup_wns < 0:
        print(f"synth: setup fails at WC after repair_design, worst slack {buffered_setup_wns:.1f} ps at "
              f"{len(buffered_endpoints)} endpoints")
        sys.exit(1)
    print(f"synth: setup met at WC after repair_design, worst slack {buffered_setup_wns:.1f} ps")


def print_endpoints(title, endpoints):
    units = OrderedDict()
    for unit, slack, _ in sorted(endpoints, key=lambda entry: entry[1]):
        count, worst, total = units.get(unit, (0, slack, 0.0))
        units[unit] = (count + 1, min(worst, slack), total + slack)
    print()
    print(f"violating setup endpoints by unit {title} (bank units summed over the four banks)")
    for unit, (count, worst, total) in units.items():
        print(f"  {unit:40s} {count:7d} endpoints  worst {worst:8.1f}  total {total:12.1f}")

    if not units:
        print("  none")


def print_worst(title, paths):
    distinct = fold_banks(paths)
    print()
    print(f"{SHOWN} worst setup paths {title}, one per endpoint, grouped by the endpoint's unit, a path "
          f"inside a bank shown once for the four banks")
    print_paths(distinct[:SHOWN])
    # A top without banks has nothing to fold, so the list above is already the top's.
    if any(split_pin(item["start"])[0] is not None or split_pin(item["end"])[0] is not None for item in paths):
        outside = [item for item in distinct if not item["inside_bank"]]
        print()
        print(f"{SHOWN} worst setup paths {title} that start or end outside a bank body")
        if outside:
            print_paths(outside[:SHOWN])
        else:
            print(f"  none among the {len(paths)} paths of the path report")


main()
