#!/usr/bin/env python3
"""Write the port declarations and the instance of a gate netlist's top for eb_gate_tb,
or a wrapper that puts the netlist in place of the RTL top under another testbench."""

import argparse
import re
import sys

DECLARATION = re.compile(r"^\s*(input|output|inout)\s*(?:wire\s*)?(\[\s*(\d+)\s*:\s*(\d+)\s*\])?\s*([^;]+);")


def read_ports(netlist, top):
    text = open(netlist, encoding="utf-8").read()
    start = re.search(r"^\s*module\s+" + re.escape(top) + r"\s*\(", text, re.MULTILINE)
    if start is None:
        sys.exit(f"make_harness.py: module {top} is not in {netlist}")
    body_end = text.find("endmodule", start.end())
    ports = []
    for line in text[start.end():body_end].splitlines():
        match = DECLARATION.match(line)
        if not match:
            continue
        direction, _, high, low, names = match.groups()
        width = abs(int(high) - int(low)) + 1 if high is not None else 1
        for name in names.split(","):
            ports.append((direction, name.strip(), width))
    return ports


def declaration(name, width, kind):
    range_text = f"[{width - 1}:0] " if width > 1 else ""
    return f"  {kind} {range_text}{name};"


def write_wrapper(arguments, ports):
    """A module with the ports of the netlist's top and the build's parameters,
    to stand in for the RTL top under a top-level testbench."""
    parameters = [parameter.split("=", 1) for parameter in arguments.param]
    lines = [f"// generated from {arguments.netlist} by dv/gate/make_harness.py",
             "`timescale 1ns / 1ps", ""]
    if parameters:
        lines.append(f"module {arguments.wrapper} #(")
        lines.append(",\n".join(f"    parameter {name} = {value}" for name, value in parameters))
        lines.append(") (")
    else:
        lines.append(f"module {arguments.wrapper} (")
    port_lines = []
    for direction, name, width in ports:
        range_text = f"[{width - 1}:0] " if width > 1 else ""
        port_lines.append(f"    {direction} wire {range_text}{name}")
    lines.append(",\n".join(port_lines))
    lines.append(");")
    lines.append("")

    # The cells have no delays. Every input but the clock and every output
    # passes through a delay of SKEW, so that no value that the testbench
    # changes at a clock edge races the registers, and the testbench reads
    # at an edge what the netlist held before it.
    lines.append("  localparam real SKEW = 0.1;")
    lines.append("")
    for direction, name, width in ports:
        if name == arguments.clock:
            continue
        lines.append(declaration(f"{name}_gate", width, "wire"))
    lines.append("")
    for direction, name, width in ports:
        if name == arguments.clock:
            continue
        if direction == "input":
            lines.append(f"  assign #SKEW {name}_gate = {name};")
        else:
            lines.append(f"  assign #SKEW {name} = {name}_gate;")
    lines.append("")

    if parameters:
        lines.append("  initial begin")
        for name, value in parameters:
            lines.append(f"    if ({name} != {value})")
            lines.append(f"      $fatal(1, \"the netlist is built with {name}={value}, not %0d\", {name});")
        lines.append("  end")
        lines.append("")

    connections = []
    for _, name, _ in ports:
        signal = name if name == arguments.clock else f"{name}_gate"
        connections.append(f"      .{name}({signal})")
    lines.append(f"  {arguments.top} netlist (")
    lines.append(",\n".join(connections))
    lines.append("  );")
    lines.append("")
    lines.append("endmodule")

    with open(arguments.output, "w", encoding="utf-8") as output:
        output.write("\n".join(lines) + "\n")


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--netlist", required=True)
    parser.add_argument("--top", required=True)
    parser.add_argument("--clock", default="clk")
    parser.add_argument("--reset", default="rst_n")
    parser.add_argument("--wrapper", help="write a module of this name around the netlist instead")
    parser.add_argument("--param", action="append", default=[], metavar="NAME=VALUE",
                        help="a parameter of the build, checked by the wrapper")
    parser.add_argument("-o", "--output", required=True)
    arguments = parser.parse_args()

    ports = read_ports(arguments.netlist, arguments.top)
    names = {name for _, name, _ in ports}
    for needed in (arguments.clock, arguments.reset):
        if needed not in names:
            sys.exit(f"make_harness.py: {arguments.top} has no port {needed}")
    if any(direction == "inout" for direction, _, _ in ports):
        sys.exit(f"make_harness.py: {arguments.top} has inout ports")

    if arguments.wrapper:
        write_wrapper(arguments, ports)
        return

    inputs = [(name, width) for direction, name, width in ports
              if direction == "input" and name not in (arguments.clock, arguments.reset)]
    outputs = [(name, width) for direction, name, width in ports if direction == "output"]
    controls = [name for name, width in outputs if width == 1]
    words = [name for name, width in outputs if width > 1]

    lines = [f"// generated from {arguments.netlist} by dv/gate/make_harness.py", ""]
    lines.append(f"  logic {arguments.clock};")
    lines.append(f"  logic {arguments.reset};")
    lines += [declaration(name, width, "logic") for name, width in inputs]
    lines += [declaration(name, width, "wire") for name, width in outputs]
    lines.append("")

    connections = [f"      .{name}({name})" for _, name, _ in ports]
    lines.append(f"  {arguments.top} dut (")
    lines.append(",\n".join(connections))
    lines.append("  );")
    lines.append("")

    lines.append("  task automatic drive_idle_inputs();")
    lines += [f"    {name} = '0;" for name, _ in inputs]
    lines.append("  endtask")
    lines.append("")

    # One-bit outputs are the control outputs and must be known after the
    # reset. Words are counted and reported.
    lines.append("  function automatic int count_unknown_controls(input bit show);")
    lines.append("    int unknown = 0;")
    for name in controls:
        lines.append(f"    if ($isunknown({name})) begin")
        lines.append("      unknown++;")
        lines.append(f"      if (show) $display(\"unknown control output {name} at %0t\", $time);")
        lines.append("    end")
    lines.append("    return unknown;")
    lines.append("  endfunction")
    lines.append("")

    lines.append("  function automatic int count_unknown_word_bits(input bit show);")
    lines.append("    int unknown = 0;")
    for name, width in outputs:
        if width == 1:
            continue
        lines.append(f"    for (int index = 0; index < {width}; index++) begin")
        lines.append(f"      if ($isunknown({name}[index])) unknown++;")
        lines.append("    end")
        lines.append(f"    if (show && $isunknown({name})) $display(\"unknown bits in output word {name}\");")
    lines.append("    return unknown;")
    lines.append("  endfunction")
    lines.append("")
    lines.append(f"  localparam int CONTROL_OUTPUTS = {len(controls)};")
    lines.append(f"  localparam int WORD_OUTPUTS = {len(words)};")

    with open(arguments.output, "w", encoding="utf-8") as output:
        output.write("\n".join(lines) + "\n")


if __name__ == "__main__":
    main()
