#!/usr/bin/env python3
"""Write an Icarus bench that takes a netlist out of reset from unknown state.

Every flop and macro starts at X. The inputs other than the clock and reset are held at 0, reset is
held low for RESET_CYCLES rising edges, and every control output must be 0 or 1 in the cycle after
reset rises and after the next rising edge. A control output is a single-bit output or a vector of
valids, readies, enables, acknowledges, grants or interrupts. The other outputs that are still X are
counted.

usage: gls_reset.py NETLIST MODULE OUT
"""
import re
import sys

RESET_CYCLES = 2
CONTROL = re.compile(r"valid|ready|irq|enable|(^|_)(en|ce|we|ack|grant)(_|$)")
PORT = re.compile(r"^\s*(input|output)\s+(?:(?:wire|reg)\s+)?(?:\[(\d+):(\d+)\]\s+)?\\?(\S+?)\s*;")


def read_ports(path, module):
    with open(path) as stream:
        text = stream.read()
    match = re.search(r"^module %s\(.*?^endmodule" % module, text, re.M | re.S)
    if not match:
        sys.exit("gls_reset: no module %s in %s" % (module, path))
    ports = []
    for line in match.group(0).splitlines():
        port = PORT.match(line)
        if port:
            width = 1 if port.group(2) is None else int(port.group(2)) - int(port.group(3)) + 1
            ports.append((port.group(1), port.group(4), width))
    return ports


def main():
    netlist, module, out = sys.argv[1:]
    ports = read_ports(netlist, module)
    names = [name for _, name, _ in ports]
    if "i_clk" not in names or "i_rst_n" not in names:
        sys.exit("gls_reset: %s has no i_clk or i_rst_n" % module)
    controls = [name for direction, name, width in ports
                if direction == "output" and (width == 1 or CONTROL.search(name))]
    others = [name for direction, name, _ in ports if direction == "output" and name not in controls]
    if not controls:
        sys.exit("gls_reset: %s has no control output" % module)

    lines = ["`timescale 1ns / 1ps", "module tb_gls_reset;", "  reg i_clk = 1'b0;",
             "  reg i_rst_n = 1'b0;", "  integer errors = 0;", "  integer unknown = 0;"]
    for direction, name, width in ports:
        if name in ("i_clk", "i_rst_n"):
            continue
        kind = "reg" if direction == "input" else "wire"
        value = " = '0" if direction == "input" else ""
        lines.append("  %s [%d:0] %s%s;" % (kind, width - 1, name, value))
    lines += ["", "  always #5 i_clk = ~i_clk;", "", "  %s dut (" % module,
              ",\n".join("      .%s(%s)" % (name, name) for name in names), "  );", ""]
    lines += ["  task check_controls(input [8*24-1:0] when);", "    begin"]
    for name in controls:
        lines += ["      if (^%s === 1'bx) begin" % name,
                  "        $display(\"FAIL: %%0s: %s is %%b\", when, %s);" % (name, name),
                  "        errors = errors + 1;", "      end"]
    lines += ["    end", "  endtask", "", "  task count_others;", "    begin"]
    for name in others:
        lines.append("      if (^%s === 1'bx) unknown = unknown + 1;" % name)
    lines += ["    end", "  endtask", "", "  initial begin",
              "    repeat (%d) @(posedge i_clk);" % RESET_CYCLES,
              "    @(negedge i_clk) i_rst_n = 1'b1;", "    #1 check_controls(\"reset released\");",
              "    @(posedge i_clk);", "    #1 check_controls(\"first edge after reset\");",
              "    count_others;",
              "    if (errors == 0) begin",
              "      $display(\"PASS: %s leaves reset with %d control outputs known, %%0d of %d other "
              "outputs still X\", unknown);" % (module, len(controls), len(others)),
              "    end else begin",
              "      $display(\"FAIL: %s: %%0d control outputs X after reset\", errors);" % module,
              "    end", "    $finish;", "  end", "", "endmodule", ""]
    with open(out, "w") as stream:
        stream.write("\n".join(lines))


if __name__ == "__main__":
    main()
