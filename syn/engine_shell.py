#!/usr/bin/env python3
"""Write an empty module for each named black box, with the ports of its first instance in a netlist."""
import re
import sys


def shell(text, module):
    instance = re.search(r"^  %s (?:\\\S+|\w+)\s+\(\n(.*?)\n  \);$" % re.escape(module), text,
                         re.M | re.S)
    if not instance:
        sys.exit("no complete %s instance in the netlist" % module)
    ports = []
    for name, net in re.findall(r"^\s+\.(\w+)\((.*)\),?$", instance.group(1), re.M):
        if not name.startswith(("i_", "o_")):
            sys.exit("unexpected port %s on the %s instance" % (name, module))
        width = len(net.strip("{} ").split(",")) if net.startswith("{") else 1
        ports.append((name, width))
    if not ports:
        sys.exit("no ports on the %s instance" % module)
    lines = ["module %s (%s);" % (module, ", ".join(name for name, _ in ports))]
    for name, width in ports:
        direction = "input" if name.startswith("i_") else "output"
        lines.append("  %s %s%s;" % (direction, "[%d:0] " % (width - 1) if width > 1 else "", name))
    lines.append("endmodule")
    return "\n".join(lines)


def main():
    if len(sys.argv) < 3:
        sys.exit("usage: engine_shell.py NETLIST MODULE...")
    with open(sys.argv[1]) as stream:
        text = stream.read()
    for module in sys.argv[2:]:
        print(shell(text, module))


if __name__ == "__main__":
    main()
