#!/usr/bin/env python3
"""Reset X check of one synthesized unit: writes its Icarus testbench, or a netlist copy with a planted X."""
import argparse
import re
import sys

PORT_DECL = re.compile(r"^\s*(input|output|inout)\s+(?:\[(\d+):(\d+)\]\s+)?(\\\S+\s|\w+)\s*;")
CELL_PIN = re.compile(r"\.(D|Q|QN)\((\\\S+\s|[\w$]+)\)")


def read_top(path, top):
    """Port list and body lines of the top module, in netlist order."""
    with open(path) as handle:
        lines = handle.readlines()
    start = next((i for i, line in enumerate(lines) if re.match(rf"module {re.escape(top)}\(", line)), None)
    if start is None:
        sys.exit(f"unit_x: no module {top} in {path}")
    end = next((i for i in range(start, len(lines)) if lines[i].startswith("endmodule")), None)
    if end is None:
        sys.exit(f"unit_x: module {top} has no end")
    ports = []
    for line in lines[start:end]:
        match = PORT_DECL.match(line)
        if match:
            direction, high, low, name = match.groups()
            width = abs(int(high) - int(low)) + 1 if high is not None else 1
            ports.append((direction, name.strip(), width))
    if not ports:
        sys.exit(f"unit_x: module {top} has no ports")
    return lines, start, end, ports


def leaf(name):
    return name.lstrip("\\").split(".")[-1]


def skipped(args, name):
    return bool(args.skip) and re.search(args.skip, name.lstrip("\\")) is not None


def escaped(name):
    return name + " " if name.startswith("\\") else name


# TESTBENCH
def testbench(args):
    _, _, _, ports = read_top(args.netlist, args.top)
    check = re.compile(args.check)
    names = {name for _, name, _ in ports}
    clocks = args.clock.split(",")
    for needed in clocks + [args.reset]:
        if needed not in names:
            sys.exit(f"unit_x: {args.top} has no port {needed}")

    declarations, connections, ties, checks = [], [], [], []
    for index, (direction, name, width) in enumerate(ports):
        signal = f"port_{index}"
        declarations.append(f"  logic [{width - 1}:0] {signal};  // {name.lstrip(chr(92))}")
        connections.append(f"      .{escaped(name)}({signal})")
        if direction == "input" and name not in clocks + [args.reset]:
            value = "'1" if leaf(name).endswith("ready") else "'0"
            ties.append(f"  assign {signal} = {value};")
        elif direction == "output" and check.search(leaf(name)) and not skipped(args, name):
            label = name.lstrip("\\")
            checks.append(f'    check_known("{label}", {width}\'({signal}), {width});')
        elif direction == "inout":
            sys.exit(f"unit_x: inout port {name} is not handled")
    if not checks:
        sys.exit(f"unit_x: no output of {args.top} matches {args.check}")
    widest = max(width for _, _, width in ports)

    clock = next(f"port_{i}" for i, (_, name, _) in enumerate(ports) if name == clocks[0])
    copies = [f"  assign port_{i} = {clock};" for i, (_, name, _) in enumerate(ports)
              if name in clocks[1:]]
    reset = next(f"port_{i}" for i, (_, name, _) in enumerate(ports) if name == args.reset)
    text = f"""// Reset X check of the {args.top} netlist, written by dv/gate/unit_x.py.
`timescale 1ns / 1ps

module tb_gate_unit;

  localparam int ResetCycles = 32;
  localparam int RunCycles = {args.cycles};
  localparam int Widest = {widest};

  // PORTS
{chr(10).join(declarations)}

  initial {clock} = 1'b0;
  always #1.0415 {clock} = ~{clock};
  initial {reset} = 1'b0;
{chr(10).join(copies)}

  // Every valid input is held low and every ready input high.
{chr(10).join(ties)}

  {args.module} u_dut (
{("," + chr(10)).join(connections)}
  );

  // CHECK
  int checks = 0;
  int failures = 0;
  int cycle = 0;

  task automatic check_known(input string name, input logic [Widest-1:0] value, input int width);
    for (int bit_index = 0; bit_index < width; bit_index++) begin
      checks++;
      if (value[bit_index] !== 1'b0 && value[bit_index] !== 1'b1) begin
        failures++;
        if (failures <= 20) begin
          $display("FAIL cycle %0d after reset: %s[%0d] is %b", cycle, name, bit_index,
                   value[bit_index]);
        end
      end
    end
  endtask

  task automatic check_outputs();
{chr(10).join(checks)}
  endtask

  // SEQUENCE
  initial begin
    repeat (ResetCycles) @(posedge {clock});
    {reset} <= 1'b1;
    while (cycle < RunCycles) begin
      @(negedge {clock});
      check_outputs();
      @(posedge {clock});
      cycle++;
    end
    $display("%0d control output bits checked over %0d cycles, %0d unknown", checks, cycle,
             failures);
    if (failures == 0 && checks > 0) $display("TEST PASSED");
    else $display("TEST FAILED");
    $finish;
  end

endmodule
"""
    with open(args.out, "w") as handle:
        handle.write(text)
    print(f"unit_x: {len(checks)} of {len(ports)} ports of {args.top} checked")


# PLANTED X
# The copy holds the flop that drives a checked output at its power-up value (its D pin reads its
# own state), as a flop without reset would. An output that no flop drives directly is cut from
# its driver and tied to X instead.
def plant(args):
    lines, start, end, ports = read_top(args.netlist, args.top)
    check = re.compile(args.check)
    outputs = [name for direction, name, width in ports if direction == "output" and width == 1
               and check.search(leaf(name)) and not skipped(args, name)]
    if not outputs:
        sys.exit(f"unit_x: no one-bit output of {args.top} matches {args.check}")

    body = "".join(lines[start:end])
    cells = re.split(r"\n(?=\s*(?:\(\*.*\*\)\s*)?\w+_ASAP7_75t_R\s)", body)
    flops = [cell for cell in cells if re.search(r"\bDFF\w+_ASAP7_75t_R\b", cell)]
    if args.flop:
        flops = [cell for cell in flops
                 if re.search(args.flop, re.search(r"_ASAP7_75t_R\s+(\S+)", cell).group(1))]
        if not flops:
            sys.exit(f"unit_x: no flop of {args.top} matches {args.flop}")
        pins = dict(CELL_PIN.findall(flops[0]))
        outputs = [pins.get("Q", pins.get("QN", "")).strip()]
    for name in outputs:
        for cell in flops:
            pins = dict(CELL_PIN.findall(cell))
            state = pins.get("Q", pins.get("QN", "")).strip()
            if state != name or "D" not in pins:
                continue
            own = escaped(name) if "Q" in pins else f"~{escaped(name)}"
            changed = cell.replace(f".D({pins['D']})", f".D({own})", 1)
            text = "".join(lines[:start]) + body.replace(cell, changed, 1) + "".join(lines[end:])
            print(f"unit_x: the flop that drives {name.lstrip(chr(92))} keeps its power-up value")
            break
        else:
            continue
        break
    else:
        name = outputs[0]
        pattern = re.compile(rf"(?<![\w$\\]){re.escape(escaped(name))}(?![\w$])")
        cut = escaped(name.rstrip() + "_cut")
        header = next(i for i in range(start, end) if lines[i].rstrip().endswith(");")) + 1
        body = [line if PORT_DECL.match(line) or re.match(r"\s*(wire\b|\(\*)", line)
                else pattern.sub(lambda match: cut, line) for line in lines[header:end]]
        wire = [f"  wire {cut};\n"]
        tie = [f"  assign {escaped(name)}= 1'bx;\n"]
        text = "".join(lines[:header] + wire + body + tie + lines[end:])
        print(f"unit_x: {name.lstrip(chr(92))} is cut from its driver and tied to X")
    with open(args.out, "w") as handle:
        handle.write(text)


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("command", choices=("tb", "plant"))
    parser.add_argument("--netlist", required=True)
    parser.add_argument("--top", required=True, help="module name in the netlist")
    parser.add_argument("--module", help="module name the testbench instantiates (default: top)")
    parser.add_argument("--check", default=r"(valid|ready|irq|busy|done|accept|deny)$",
                        help="outputs whose last name part matches are checked")
    parser.add_argument("--skip", help="outputs whose name matches are not checked (data named like a valid)")
    parser.add_argument("--clock", default="clk", help="clock ports, comma-separated, all on one clock")
    parser.add_argument("--reset", default="rst_n")
    parser.add_argument("--cycles", type=int, default=200)
    parser.add_argument("--flop", help="plant: hold the first flop whose instance name matches")
    parser.add_argument("--out", required=True)
    args = parser.parse_args()
    args.module = args.module or args.top
    if args.command == "tb":
        testbench(args)
    else:
        plant(args)


if __name__ == "__main__":
    main()
