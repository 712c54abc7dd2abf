#!/usr/bin/env python3
"""Reset from X on a synthesized bt_l2 netlist in Icarus.

Every flip-flop, latch and macro row starts unknown. The testbench holds rst_n low with every
other input low, releases it and checks the control outputs at every falling edge from the first
rising edge in reset on, until l2_ready has been high for a while. The readies that the
specification holds low during reset are checked from the first cycle. It fails on an unknown
control output, on l2_ready never rising, and on any error of the tools. Data outputs are only
counted.
"""
import argparse
import os
import re
import subprocess
import sys

CONTROL = [
    "l2_ready", "l2_restored", "irq", "core_req_ready", "core_rsp_valid", "core_snp_valid",
    "core_snprsp_ready", "m_axi_awvalid", "m_axi_wvalid", "m_axi_bready", "m_axi_arvalid",
    "m_axi_rready", "pready", "pslverr", "pwr_accept", "pwr_deny", "sram_pair_pwr_en",
]
# Readies that must be low in every cycle of reset, the first included.
RESET_LOW = ["core_req_ready", "core_snprsp_ready", "pready", "l2_ready", "m_axi_bready", "m_axi_rready"]
STDCELL_FILES = ["asap7sc7p5t_AO_RVT_TT_201020.v", "asap7sc7p5t_INVBUF_RVT_TT_201020.v",
                 "asap7sc7p5t_OA_RVT_TT_201020.v", "asap7sc7p5t_SIMPLE_RVT_TT_201020.v"]

# SEQUENTIAL CELLS
# The library models of the flip-flops update in the active region, so a flop behind a clock gate
# would see data that flops on the ungated clock changed at the same edge. These models use
# nonblocking updates instead, as the flow's own dff.v does.
SEQUENTIAL = """
module DFFHQNx1_ASAP7_75t_R (QN, D, CLK);
  output reg QN;
  input D, CLK;
  always @(posedge CLK) QN <= ~D;
endmodule

module DFFHQNx2_ASAP7_75t_R (QN, D, CLK);
  output reg QN;
  input D, CLK;
  always @(posedge CLK) QN <= ~D;
endmodule

module DFFHQNx3_ASAP7_75t_R (QN, D, CLK);
  output reg QN;
  input D, CLK;
  always @(posedge CLK) QN <= ~D;
endmodule

module DFFHQx4_ASAP7_75t_R (Q, D, CLK);
  output reg Q;
  input D, CLK;
  always @(posedge CLK) Q <= D;
endmodule

module ICGx1_ASAP7_75t_R (GCLK, ENA, SE, CLK);
  output GCLK;
  input ENA, SE, CLK;
  reg enable_latched;
  always @(CLK or ENA or SE) if (!CLK) enable_latched <= ENA | SE;
  assign GCLK = CLK & enable_latched;
endmodule
"""


def fail(message):
    sys.exit(f"gate_reset: {message}")


def top_ports(netlist, top):
    text = open(netlist).read()
    start = re.search(r"^module " + re.escape(top) + r"\s*\(", text, re.M)
    if not start:
        fail(f"no module {top} in {netlist}")
    body = text[start.end():text.index("endmodule", start.end())]
    ports = []
    for match in re.finditer(r"^\s*(input|output)\s+(?:\[(\d+):(\d+)\]\s+)?(\w+)\s*;", body, re.M):
        width = int(match.group(2)) - int(match.group(3)) + 1 if match.group(2) else 1
        ports.append((match.group(1), width, match.group(4)))
    if not ports:
        fail(f"no ports found for {top}")
    return ports


def testbench(ports, top, reset_cycles, cycles, settle, control, reset_low, ready):
    names = {name for _, _, name in ports}
    for name in control + reset_low + ([ready] if ready else []):
        if name not in names:
            fail(f"control output {name} is not a port of {top}")
    lines = ["`timescale 1ns/1ps", "module tb_gate_reset;", "  reg clk = 1'b0;", "  reg rst_n;"]
    for direction, width, name in ports:
        if name in ("clk", "rst_n"):
            continue
        range_text = f"[{width - 1}:0] " if width > 1 else ""
        kind = "reg" if direction == "input" else "wire"
        lines.append(f"  {kind} {range_text}{name};")
    lines += ["", "  always #1.0415 clk = ~clk;", "", f"  {top} u_dut ("]
    lines.append(",\n".join(f"      .{name}({name})" for _, _, name in ports))
    lines += ["  );", ""]
    lines += ["  integer cycle;", "  integer unknown_cycles;", "  integer ready_cycle;", ""]
    lines.append("  task check_control(input integer in_reset);")
    lines.append("    begin")
    # Valid outputs are only defined from the first edge in reset, readies from the first cycle.
    for name in control:
        lines.append(f"      if (cycle > 0 && ^{name} === 1'bx) begin")
        lines.append("        unknown_cycles = unknown_cycles + 1;")
        lines.append(f"        $display(\"cycle %0d: {name} is %b\", cycle, {name});")
        lines.append("      end")
    for name in reset_low:
        lines.append(f"      if (in_reset && {name} !== 0) begin")
        lines.append("        unknown_cycles = unknown_cycles + 1;")
        lines.append(f"        $display(\"cycle %0d: {name} is %b in reset\", cycle, {name});")
        lines.append("      end")
    lines += ["    end", "  endtask", ""]
    lines.append("  task count_data;")
    lines.append("    integer bits;")
    lines.append("    begin")
    for direction, width, name in ports:
        if direction == "output" and name not in control:
            lines.append("      bits = 0;")
            if width == 1:
                lines.append(f"      if ({name} === 1'bx) bits = 1;")
            else:
                lines.append(f"      for (cycle = 0; cycle < {width}; cycle = cycle + 1) "
                             f"if ({name}[cycle] === 1'bx) bits = bits + 1;")
            lines.append(f"      if (bits != 0) $display(\"data output {name}: %0d of {width} bits unknown\", bits);")
    lines += ["    end", "  endtask", ""]
    lines += ["  initial begin", "    unknown_cycles = 0;", "    ready_cycle = -1;", "    rst_n = 1'b0;"]
    for direction, _, name in ports:
        if direction == "input" and name not in ("clk", "rst_n"):
            lines.append(f"    {name} = 0;")
    lines += [
        "    #0.5;",
        "    cycle = 0;",
        "    check_control(1);",
        f"    repeat ({reset_cycles}) begin",
        "      @(negedge clk);",
        "      cycle = cycle + 1;",
        "      check_control(1);",
        "    end",
        "    rst_n = 1'b1;",
        f"    while (cycle < {reset_cycles + cycles} && (ready_cycle < 0 || cycle < ready_cycle + {settle})) begin",
        "      @(negedge clk);",
        "      cycle = cycle + 1;",
        "      check_control(0);",
        f"      if (ready_cycle < 0 && {ready or 'rst_n'} === 1'b1) ready_cycle = cycle;",
        "    end",
        f"    if (ready_cycle < 0) $display(\"FAIL: {ready} did not rise within %0d cycles of reset\", {cycles});",
        f"    else $display(\"{ready or 'rst_n'} rose %0d cycles after the release of reset\", ready_cycle - {reset_cycles});",
        "    count_data;",
        "    if (unknown_cycles != 0) $display(\"FAIL: %0d unknown or wrong control outputs\", unknown_cycles);",
        "    if (ready_cycle >= 0 && unknown_cycles == 0) $display(\"PASS: every control output known\");",
        "    $finish;",
        "  end",
        "endmodule",
        "",
    ]
    return "\n".join(lines)


def run(command, log):
    with open(log, "w") as handle:
        result = subprocess.run(command, stdout=handle, stderr=subprocess.STDOUT)
    if result.returncode != 0:
        print(open(log).read()[-3000:])
        fail(f"{command[0]} failed, log in {log}")


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--netlist", required=True, help="synthesized bt_l2 netlist")
    parser.add_argument("--build", required=True)
    parser.add_argument("--top", default="bt_l2")
    parser.add_argument("--reset-cycles", type=int, default=8)
    parser.add_argument("--cycles", type=int, default=3000, help="cycles after reset to wait for l2_ready")
    parser.add_argument("--settle", type=int, default=100, help="cycles checked after l2_ready rises")
    parser.add_argument("--control", default=",".join(CONTROL), help="comma-separated control outputs")
    parser.add_argument("--reset-low", default=",".join(RESET_LOW),
                        help="comma-separated outputs that must be low in every cycle of reset")
    parser.add_argument("--ready", default="l2_ready",
                        help="output that marks the end of initialization, empty to check --settle cycles")
    parser.add_argument("--platform", default=os.path.join(os.environ.get("FLOW_HOME", "/opt/orfs/flow"),
                                                           "platforms/asap7"))
    args = parser.parse_args()
    os.makedirs(args.build, exist_ok=True)
    here = os.path.dirname(os.path.abspath(__file__))
    root = os.path.dirname(os.path.dirname(here))

    models = os.path.join(args.build, "macro_models.v")
    subprocess.run([sys.executable, os.path.join(root, "syn/macro_views.py"), "--models", "--out", models,
                    "--lib-dir", os.path.join(args.platform, "lib/NLDM")], check=True)
    sequential = os.path.join(args.build, "sequential_cells.v")
    with open(sequential, "w") as handle:
        handle.write("// Written by dv/lib_tb/gate_reset.py.\n" + SEQUENTIAL)
    bench = os.path.join(args.build, "tb_gate_reset.v")
    with open(bench, "w") as handle:
        handle.write("// Written by dv/lib_tb/gate_reset.py.\n")
        handle.write(testbench(top_ports(args.netlist, args.top), args.top, args.reset_cycles, args.cycles,
                               args.settle, [name for name in args.control.split(",") if name],
                               [name for name in args.reset_low.split(",") if name], args.ready))

    cells = [os.path.join(args.platform, "verilog/stdcell", name) for name in STDCELL_FILES]
    binary = os.path.join(args.build, "tb_gate_reset.vvp")
    run(["iverilog", "-g2005", "-o", binary, "-s", "tb_gate_reset", bench, args.netlist, models, sequential]
        + cells, os.path.join(args.build, "compile.log"))
    log = os.path.join(args.build, "sim.log")
    run(["vvp", "-n", binary], log)
    text = open(log).read()
    print(text[-4000:])
    if "PASS: every control output known" not in text or "FAIL" in text:
        fail("reset from X failed")


main()
