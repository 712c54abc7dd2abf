#!/usr/bin/env python3
"""Write syn/macro_blackboxes.sv, the port views of the ASAP7 macros, from their Liberty files.

With --models it writes behavioral models of the memory macros instead, for simulating a
synthesized netlist. They follow dv/models: a single-port write leaves the read data as it was,
and a register-file read in the cycle of a write to its row returns the old row. An unknown
enable or address makes the read data unknown and, when a write may happen, every row.
"""
import argparse
import gzip
import os
import re
import sys

MACROS = [
    "fakeram7_64x21", "fakeram7_64x25", "fakeram7_64x28", "fakeram7_64x256", "fakeram7_128x64",
    "fakeram7_256x32", "fakeram7_256x34", "fakeram7_256x256", "fakeram7_2048x39",
    "fakeram_256x128", "fakeram_256x64", "fakeram_32x46", "fakeram_512x8", "fakeram_64x20",
    "fakeram_64x22", "fakeregfile_32x46", "fakeregfile_64x64", "fakeregfile_128x64",
]
CELLS = [
    ("asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib", "ICGx1_ASAP7_75t_R"),
    ("asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz", "BUFx2_ASAP7_75t_R"),
]


def read(path):
    opener = gzip.open if path.endswith(".gz") else open
    with opener(path, "rt") as handle:
        return handle.read()


def cell_body(text, cell):
    start = re.search(r"\bcell\s*\(\s*" + re.escape(cell) + r"\s*\)\s*\{", text)
    if not start:
        sys.exit(f"macro_views: cell {cell} not found")
    depth, index = 1, start.end()
    while depth:
        if index >= len(text):
            sys.exit(f"macro_views: cell {cell} is not closed")
        depth += {"{": 1, "}": -1}.get(text[index], 0)
        index += 1
    return text[start.end():index - 1]


def ports(text, cell):
    types = {}
    for match in re.finditer(r"type\s*\(\s*(\w+)\s*\)\s*\{([^}]*)\}", text):
        width = re.search(r"bit_width\s*:\s*(\d+)", match.group(2))
        if width:
            types[match.group(1)] = int(width.group(1))
    body = cell_body(text, cell)
    found = []
    for match in re.finditer(r"\b(pin|bus)\s*\(\s*(\w+)\s*\)\s*\{", body):
        rest = body[match.end():]
        direction = re.search(r"direction\s*:\s*(\w+)", rest)
        if not direction:
            sys.exit(f"macro_views: {cell}.{match.group(2)} has no direction")
        width = 1
        if match.group(1) == "bus":
            bus_type = re.search(r"bus_type\s*:\s*(\w+)", rest)
            if not bus_type or bus_type.group(1) not in types:
                sys.exit(f"macro_views: {cell}.{match.group(2)} has no known bus type")
            width = types[bus_type.group(1)]
        found.append((direction.group(1), width, match.group(2)))
    if not found:
        sys.exit(f"macro_views: {cell} has no pins")
    return found


def module(cell, pins):
    lines = ["(* blackbox *)", f"module {cell} ("]
    # Internal pins, such as a clock gate's latch output, are not ports.
    pins = [pin for pin in pins if pin[0] != "internal"]
    for index, (direction, width, name) in enumerate(pins):
        kind = {"input": "input ", "output": "output"}.get(direction)
        if kind is None:
            sys.exit(f"macro_views: {cell}.{name} has direction {direction}")
        range_text = f"[{width - 1}:0] " if width > 1 else ""
        comma = "," if index < len(pins) - 1 else ""
        lines.append(f"    {kind} logic {range_text}{name}{comma}")
    lines += [");", "endmodule", ""]
    return "\n".join(lines)


def model(cell, pins):
    widths = {name: width for _, width, name in pins}
    lines = [f"module {cell} ("]
    ports_text = []
    for direction, width, name in pins:
        if direction == "internal":
            continue
        kind = "output reg" if direction == "output" else "input"
        range_text = f"[{width - 1}:0] " if width > 1 else ""
        ports_text.append(f"    {kind} {range_text}{name}")
    lines.append(",\n".join(ports_text))
    lines.append(");")
    if "ce_in" in widths:
        width, address_width = widths["rd_out"], widths["addr_in"]
        lines += [f"  reg [{width - 1}:0] mem[0:{2 ** address_width - 1}];",
                  "  integer row;", "",
                  "  always @(posedge clk) begin",
                  "    if (ce_in !== 1'b0 && (ce_in !== 1'b1 || we_in !== 1'b0 && we_in !== 1'b1 ||",
                  "                           ^addr_in === 1'bx)) begin",
                  f"      rd_out <= {{{width}{{1'bx}}}};",
                  "      if (we_in !== 1'b0) begin",
                  f"        for (row = 0; row < {2 ** address_width}; row = row + 1) mem[row] <= {{{width}{{1'bx}}}};",
                  "      end",
                  "    end else if (ce_in) begin",
                  "      if (we_in) mem[addr_in] <= wd_in;",
                  "      else rd_out <= mem[addr_in];",
                  "    end",
                  "  end"]
    elif "wen_in" in widths:
        width, address_width = widths["rdata_out"], widths["raddr_in"]
        lines += [f"  reg [{width - 1}:0] mem[0:{2 ** address_width - 1}];",
                  "  integer row;", "",
                  "  always @(posedge wclk) begin",
                  "    if (wen_in !== 1'b0 && (wen_in !== 1'b1 || ^waddr_in === 1'bx)) begin",
                  f"      for (row = 0; row < {2 ** address_width}; row = row + 1) mem[row] <= {{{width}{{1'bx}}}};",
                  "    end else if (wen_in) begin",
                  "      mem[waddr_in] <= (mem[waddr_in] & ~wmask_in) | (wdata_in & wmask_in);",
                  "    end",
                  "  end", "",
                  "  always @(posedge rclk) begin",
                  f"    if (ren_in !== 1'b0 && (ren_in !== 1'b1 || ^raddr_in === 1'bx)) rdata_out <= {{{width}{{1'bx}}}};",
                  "    else if (ren_in) rdata_out <= mem[raddr_in];",
                  "  end"]
    else:
        sys.exit(f"macro_views: no model for the pins of {cell}")
    lines += ["endmodule", ""]
    return "\n".join(lines)


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--lib-dir", default=os.path.join(
        os.environ.get("FLOW_HOME", "/opt/orfs/flow"), "platforms/asap7/lib/NLDM"))
    parser.add_argument("--out", default="syn/macro_blackboxes.sv")
    parser.add_argument("--models", action="store_true", help="write behavioral models of the memory macros")
    args = parser.parse_args()
    if args.models:
        parts = ["// Generated by syn/macro_views.py --models from the ASAP7 Liberty files.\n"]
        for cell in MACROS:
            parts.append(model(cell, ports(read(os.path.join(args.lib_dir, cell + ".lib")), cell)))
        with open(args.out, "w") as handle:
            handle.write("\n".join(parts))
        return
    parts = ["// Generated by syn/macro_views.py from the ASAP7 Liberty files. Port views of the\n"
             "// memory macros and of the standard cells in the RTL, read by elab in place of the cells.\n"]
    for cell in MACROS:
        parts.append(module(cell, ports(read(os.path.join(args.lib_dir, cell + ".lib")), cell)))
    for lib, cell in CELLS:
        parts.append(module(cell, ports(read(os.path.join(args.lib_dir, lib)), cell)))
    with open(args.out, "w") as handle:
        handle.write("\n".join(parts))


main()
