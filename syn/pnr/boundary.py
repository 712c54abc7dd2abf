#!/usr/bin/env python3
"""Classify the ports of one unit: outputs driven straight from a register, gated clock outputs,
inputs that reach registers only, and input-to-output paths through logic alone."""
import argparse
import json
import os
import subprocess
import sys
import tempfile

SEQUENTIAL = ("$dff", "$dffe", "$sdff", "$sdffe", "$sdffce", "$adff", "$adffe", "$aldff",
              "$aldffe", "$dffsr", "$dffsre")
# Cells whose outputs follow no input in the same cycle: registers, macros and the clock gate.
MACRO_PREFIXES = ("fakeram", "fakeregfile", "ICG")
# The buffer that the RAM wrappers put in front of each macro tile.
TILE_BUFFER = "BUFx2_ASAP7_75t_R"


def run_yosys(top, params, flist, blackboxes, folder, json_path):
    settings = " ".join(f"-G {name}={value}" for name, value in params)
    glue = "tcl syn/pnr/glue.tcl" if blackboxes else ""
    script = f"""
read_slang --keep-hierarchy --allow-toplevel-iface-ports -D SYNTHESIS \
  --top {top} {settings} -f {flist} syn/macro_blackboxes.sv
hierarchy -check -top {top}
{glue}
proc
flatten
opt -full
opt_dff
memory -nomap
opt_clean -purge
write_json {json_path}
"""
    environment = dict(os.environ, PNR_GLUE_TOP=top, PNR_BLACKBOXES=" ".join(blackboxes),
                       PNR_GLUE_WIRES=os.path.join(folder, "wires.txt"))
    result = subprocess.run(["yosys", "-q", "-p", script], capture_output=True, text=True,
                            env=environment)
    if result.returncode != 0:
        sys.exit(f"boundary: yosys failed on {top}\n{result.stderr[-3000:]}")


def is_sequential(cell):
    kind = cell["type"]
    return kind in SEQUENTIAL or kind.startswith("$mem") or kind.startswith(MACRO_PREFIXES)


def classify(netlist, top):
    module = netlist["modules"][top]
    ports = module["ports"]
    cells = module["cells"]

    # BIT DRIVERS AND LOADS
    driver = {}
    loads = {}
    for name, cell in cells.items():
        directions = cell.get("port_directions", {})
        for pin, bits in cell["connections"].items():
            for bit in bits:
                if isinstance(bit, str):
                    continue
                if directions.get(pin) == "output":
                    driver[bit] = (name, pin)
                else:
                    loads.setdefault(bit, []).append((name, pin))

    def data_pin(cell, pin):
        return pin in ("D", "EN", "SRST", "CE") or cell["type"].startswith(MACRO_PREFIXES) \
            or cell["type"].startswith("$mem")

    # INPUTS
    # An input is register-fed when every load of every bit is a register or macro pin. A tile
    # buffer counts as the macro pins it drives.
    def register_fed(bit):
        for cell_name, pin in loads.get(bit, []):
            cell = cells[cell_name]
            if cell["type"] == TILE_BUFFER:
                if not all(register_fed(out) for out in cell["connections"]["Y"] if not isinstance(out, str)):
                    return False
            elif not (is_sequential(cell) and data_pin(cell, pin)):
                return False
        return True

    input_class = {}
    for name, port in ports.items():
        if port["direction"] != "input":
            continue
        direct = all(register_fed(bit) for bit in port["bits"])
        input_class[name] = "register" if direct else "logic"

    # OUTPUTS
    # An output driven by a clock-gating cell is a gated clock, not data.
    input_bits = {bit for port in ports.values() if port["direction"] == "input"
                  for bit in port["bits"]}
    output_class = {}
    for name, port in ports.items():
        if port["direction"] != "output":
            continue
        sources = [driver.get(bit) for bit in port["bits"] if not isinstance(bit, str)]
        if sources and all(source and cells[source[0]]["type"].startswith("ICG") for source in sources):
            output_class[name] = "clock"
            continue
        direct = True
        for bit in port["bits"]:
            if isinstance(bit, str):
                continue
            source = driver.get(bit)
            if source is None:
                direct = direct and bit not in input_bits
                continue
            if not is_sequential(cells[source[0]]):
                direct = False
        output_class[name] = "register" if direct else "logic"

    # FEEDTHROUGH
    # Walk forward from each input through combinational cells to the outputs it reaches.
    output_of_bit = {}
    for name, port in ports.items():
        if port["direction"] == "output":
            for bit in port["bits"]:
                output_of_bit.setdefault(bit, set()).add(name)
    through = {}
    for name, port in ports.items():
        if port["direction"] != "input" or name in ("clk", "clk_free"):
            continue
        reached = set()
        seen = set()
        entered = set()
        frontier = [b for b in port["bits"] if not isinstance(b, str)]
        while frontier:
            bit = frontier.pop()
            if bit in seen:
                continue
            seen.add(bit)
            reached |= output_of_bit.get(bit, set())
            for cell_name, _pin in loads.get(bit, []):
                # A wide mux is reached through many of its input bits, and its outputs are
                # queued once, because queueing them per bit made the walk quadratic.
                if cell_name in entered:
                    continue
                entered.add(cell_name)
                cell = cells[cell_name]
                if is_sequential(cell):
                    continue
                for pin, bits in cell["connections"].items():
                    if cell.get("port_directions", {}).get(pin) == "output":
                        frontier.extend(b for b in bits if not isinstance(b, str))
        if reached:
            through[name] = sorted(reached)
    return input_class, output_class, through


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--top", required=True)
    parser.add_argument("--flist", required=True)
    parser.add_argument("--params", nargs="*", default=[])
    parser.add_argument("--blackboxes", nargs="*", default=[],
                        help="parts of the unit left out as black boxes")
    args = parser.parse_args()
    if len(args.params) % 2:
        sys.exit("boundary: parameters come as name and value pairs")
    params = list(zip(args.params[0::2], args.params[1::2]))

    with tempfile.TemporaryDirectory() as folder:
        flat = os.path.join(folder, "files.f")
        listed = subprocess.run([sys.executable, "scripts/flist.py", args.flist, "rtl/lib/synth.f"],
                                capture_output=True, text=True, check=True).stdout
        with open(flat, "w") as handle:
            handle.write(listed)
        json_path = os.path.join(folder, "netlist.json")
        run_yosys(args.top, params, flat, args.blackboxes, folder, json_path)
        with open(json_path) as handle:
            netlist = json.load(handle)

    input_class, output_class, through = classify(netlist, args.top)
    for name in sorted(input_class):
        print(f"input {input_class[name]} {name}")
    for name in sorted(output_class):
        print(f"output {output_class[name]} {name}")
    for name in sorted(through):
        print(f"through {name} {' '.join(through[name])}")


if __name__ == "__main__":
    main()
