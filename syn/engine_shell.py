#!/usr/bin/env python3
"""Write an empty cel_t1_engine with the ports of its first instance in a top-level netlist."""
import re
import sys


def main():
    netlist, = sys.argv[1:]
    lines = []
    with open(netlist) as text:
        for line in text:
            if lines or line.startswith("  cel_t1_engine "):
                lines.append(line)
                if line.strip() == ");":
                    break
    if not lines or lines[-1].strip() != ");":
        sys.exit("no complete cel_t1_engine instance in %s" % netlist)

    ports = []
    for match in re.finditer(r"^\s+\.(\w+)\((.*)\),?$", "".join(lines), re.M):
        name, net = match.groups()
        if not name.startswith(("i_", "o_")):
            sys.exit("unexpected port %s on the engine instance" % name)
        width = len(net.strip("{} ").split(",")) if net.startswith("{") else 1
        ports.append((name, width))
    if not ports:
        sys.exit("no ports on the engine instance")

    print("module cel_t1_engine (%s);" % ", ".join(name for name, _ in ports))
    for name, width in ports:
        direction = "input" if name.startswith("i_") else "output"
        print("  %s %s%s;" % (direction, "[%d:0] " % (width - 1) if width > 1 else "", name))
    print("endmodule")


if __name__ == "__main__":
    main()
