#!/usr/bin/env python3
"""Reset check bench of a routed block"""

import fnmatch
import re
import sys
from pathlib import Path

HALF_PERIODS = {"clk_noc": 1111, "clk": 1111, "sub_clk": 1111, "tile_clk": 1667, "mgr_clk": 1667}
RESET = re.compile(r"^(rst_n|rst_\w+_n|\w+_rst_n)$")
PORT = re.compile(r"^\s*(input|output)\s+(?:\[(\d+):(\d+)\]\s+)?(\w+);")
RESET_CYCLES = 5
CHECK_CYCLES = 10


def read_ports(netlist, top):
    """Return the ports of the top module as (direction, width, name)"""
    ports, inside = [], False
    for line in netlist.read_text().splitlines():
        if line.startswith(f"module {top} ") or line.startswith(f"module {top}("):
            inside = True
        elif inside and line.startswith("endmodule"):
            break
        elif inside and (match := PORT.match(line)):
            direction, high, low, name = match.groups()
            width = abs(int(high) - int(low)) + 1 if high else 1
            ports.append((direction, width, name))
    if not ports:
        raise SystemExit(f"gate: no ports of {top} in {netlist}")
    return ports


def bench(top, ports, data_patterns):
    """Write the bench text: clocks running, inputs idle, resets pulsed, outputs checked"""
    clocks = [name for direction, _, name in ports if direction == "input" and name in HALF_PERIODS]
    resets = [name for direction, _, name in ports if direction == "input" and RESET.match(name)]
    outputs = [name for direction, _, name in ports if direction == "output"]
    data = [name for name in outputs if any(fnmatch.fnmatch(name, p) for p in data_patterns)]
    control = [name for name in outputs if name not in data]
    if not clocks or not resets or not control:
        raise SystemExit(f"gate: {top} needs a clock, a reset and a control output")
    check = clocks[0] if "clk_noc" not in clocks else "clk_noc"

    lines = ["// Routed block reset check", "", "`timescale 1ps / 1ps", "", "module tb_gate;", ""]
    for direction, width, name in ports:
        kind = "logic" if direction == "input" else "wire"
        vector = f" [{width - 1}:0]" if width > 1 else ""
        initial = " = 1'b0" if name in clocks else ""
        lines.append(f"  {kind}{vector} {name}{initial};")
    lines += ["", "  int unsigned errors = 0;", "", f"  {top} dut ("]
    lines += [f"      .{name}({name})," for _, _, name in ports]
    lines[-1] = lines[-1].rstrip(",")
    lines += ["  );", ""]
    lines += [f"  always #({HALF_PERIODS[name]}) {name} = ~{name};" for name in clocks]

    # Check the control outputs, and list the data outputs still unknown
    lines += ["", "  task automatic check_outputs(input string phase);"]
    for name in control:
        lines += [f"    if ($isunknown({name})) begin",
                  "      errors++;",
                  f'      $display("gate: {name} unknown %s at %0t ps", phase, $time);',
                  "    end"]
    lines.append("  endtask")
    lines += ["", "  function automatic int unsigned unknown_controls();",
              "    return " + " + ".join(f"int'($isunknown({name}))" for name in control) + ";",
              "  endfunction"]
    lines += ["", "  task automatic list_data;"]
    for name in data:
        lines.append(f'    if ($isunknown({name})) $display("gate: data output {name} unknown");')
    lines += ["  endtask", ""]

    idle = [name for direction, _, name in ports
            if direction == "input" and name not in clocks and name not in resets]
    lines += ["  initial begin", "    // Hold every input idle, with the flops left unknown"]
    lines += [f"    {name} = '0;" for name in idle]
    lines += [f"    {name} = 1'b1;" for name in resets]
    lines += [f"    @(negedge {check});", "",
              f'    $display("gate: {top}, {len(control)} control and {len(data)} data outputs");',
              '    $display("gate: %0d control outputs unknown before reset", unknown_controls());',
              f'    $display("gate: reset asserted for {RESET_CYCLES} cycles");']
    lines += [f"    {name} = 1'b0;" for name in resets]
    lines += [f"    repeat ({RESET_CYCLES}) @(negedge {check});", '    check_outputs("in reset");', ""]
    lines += [f"    {name} = 1'b1;" for name in resets]
    lines += [f'    $display("gate: reset released, checking {CHECK_CYCLES} cycles");',
              f"    repeat ({CHECK_CYCLES}) begin",
              f"      @(negedge {check});",
              '      check_outputs("after reset");',
              "    end",
              "    list_data();",
              "    if (errors != 0) begin",
              '      $fatal(1, "gate: FAIL, %0d unknown control outputs", errors);',
              "    end",
              '    $display("gate: PASS, every control output known after reset");',
              "    $finish;",
              "  end", "", "endmodule"]
    return "\n".join(lines) + "\n"


def main():
    if len(sys.argv) < 4:
        print("usage: gate_bench.py NETLIST TOP OUTPUT [DATA_PATTERN...]")
        return 2
    netlist, top, output = Path(sys.argv[1]), sys.argv[2], Path(sys.argv[3])
    ports = read_ports(netlist, top)
    output.write_text(bench(top, ports, sys.argv[4:]))
    print(f"gate: bench of {top} with {len(ports)} ports written to {output}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
