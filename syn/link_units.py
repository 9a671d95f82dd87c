#!/usr/bin/env python3
"""Prepare a netlist with black-box units for linking and list the instances of those units.

Yosys writes the parameters of every black-box instance, and the Verilog reader of OpenSTA takes no
parameter values on an instance, so they are cut from the netlist, which is rewritten in place.
The instance names go to standard output, one a line.
"""
import re
import sys


def main():
    if len(sys.argv) < 3:
        sys.exit("usage: link_units.py NETLIST MODULE...")
    netlist, modules = sys.argv[1], sys.argv[2:]
    with open(netlist) as stream:
        text = stream.read()

    names = "|".join(re.escape(module) for module in modules)
    text = re.sub(r"^(  (?:%s)) #\(\n(?:    \.\w+\([^()\n]*\),?\n)*  \) " % names, r"\1 ", text,
                  flags=re.M)
    if re.search(r"^  (?:%s) #\(" % names, text, re.M):
        sys.exit("%s: a parameter list of a black-box instance could not be cut" % netlist)

    found = {}
    for module, instance in re.findall(r"^  (%s) (\\\S+|\w+)\s+\($" % names, text, re.M):
        found.setdefault(module, []).append(instance.lstrip("\\"))
    missing = [module for module in modules if module not in found]
    if missing:
        sys.exit("%s: no instance of %s" % (netlist, " ".join(missing)))

    with open(netlist, "w") as stream:
        stream.write(text)
    for module in modules:
        for instance in found[module]:
            print(instance)


if __name__ == "__main__":
    main()
