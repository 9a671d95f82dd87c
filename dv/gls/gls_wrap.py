#!/usr/bin/env python3
"""Write a gate-level stand-in for a unit: the unit's own RTL port list around its netlist.

The netlist module is renamed to <unit>_netlist beside it, so that a unit bench instances the
stand-in exactly as it instances the RTL. Unpacked array ports are flat vectors in the netlist,
with element 0 in the top bits.

usage: gls_wrap.py RTL NETLIST UNIT OUT_NETLIST OUT_WRAPPER [PORT=EXPRESSION ...]

A PORT=EXPRESSION pair drives a netlist input from an expression instead of the port of the same
name, for a port whose width comes from a parameter that the bench sets differently.
"""
import re
import sys

RTL_PORT = re.compile(r"^\s*(input|output)\b.*?(\w+)\s*((?:\[[^\]]+\]\s*)*),?\s*(?://.*)?$")
NET_PORT = re.compile(r"^\s*(input|output)\s+(?:(?:wire|reg)\s+)?(?:\[(\d+):(\d+)\]\s+)?\\?(\S+?)\s*;")


def rtl_header(path, unit):
    with open(path) as stream:
        text = stream.read()
    match = re.search(r"^module %s\b.*?^\);" % unit, text, re.M | re.S)
    if not match:
        sys.exit("gls_wrap: no module %s in %s" % (unit, path))
    ports = {}
    for line in match.group(0).splitlines():
        port = RTL_PORT.match(line)
        if port:
            dims = re.findall(r"\[([^\]]+)\]", port.group(3))
            ports[port.group(2)] = (port.group(1), dims)
    if not ports:
        sys.exit("gls_wrap: no port of %s in %s" % (unit, path))
    return match.group(0), ports


def rename_netlist(path, unit, out):
    with open(path) as stream:
        text = stream.read()
    renamed, count = re.subn(r"^module %s\s*\(" % unit, "module %s_netlist(" % unit, text,
                             flags=re.M)
    if count != 1:
        sys.exit("gls_wrap: no module %s in %s" % (unit, path))
    with open(out, "w") as stream:
        stream.write(renamed)
    ports = {}
    header = re.search(r"^module %s_netlist\(.*?^endmodule" % unit, renamed, re.M | re.S)
    for line in header.group(0).splitlines():
        port = NET_PORT.match(line)
        if port:
            width = 1 if port.group(2) is None else int(port.group(2)) - int(port.group(3)) + 1
            ports[port.group(4)] = (port.group(1), width)
    return ports


def flat_map(name, direction, dims, width):
    sizes = [dim if ":" not in dim else "(%s) + 1" % dim.split(":")[0] for dim in dims]
    element = name + "".join("[0]" for _ in dims)
    indices = ["i%d" % level for level in range(len(dims))]
    lines = ["  logic [%d:0] %s_flat;" % (width - 1, name)]
    flat = indices[0]
    for index, size in zip(indices[1:], sizes[1:]):
        flat = "(%s) * (%s) + %s" % (flat, size, index)
    total = " * ".join("(%s)" % size for size in sizes)
    for level, (index, size) in enumerate(zip(indices, sizes)):
        lines.append("%sfor (genvar %s = 0; %s < %s; %s++) begin : g_%s_%d" % (
            "  " * (level + 1), index, index, size, index, name, level))
    pad = "  " * (len(dims) + 1)
    target = name + "".join("[%s]" % index for index in indices)
    slice_ = "%s_flat[(%s - 1 - (%s)) * $bits(%s) +: $bits(%s)]" % (name, total, flat, element,
                                                                 element)
    if direction == "output":
        lines.append("%sassign %s = %s;" % (pad, target, slice_))
    else:
        lines.append("%sassign %s = %s;" % (pad, slice_, target))
    for level in reversed(range(len(dims))):
        lines.append("%send" % ("  " * (level + 1)))
    return lines


def main():
    if len(sys.argv) < 6:
        sys.exit(__doc__)
    rtl, netlist, unit, out_netlist, out_wrapper = sys.argv[1:6]
    fills = dict(pair.split("=", 1) for pair in sys.argv[6:])
    header, rtl_ports = rtl_header(rtl, unit)
    net_ports = rename_netlist(netlist, unit, out_netlist)
    missing = sorted(set(rtl_ports) ^ set(net_ports))
    if missing:
        sys.exit("gls_wrap: ports not in both RTL and netlist: %s" % ", ".join(missing))
    body = []
    connections = []
    for name, (direction, width) in net_ports.items():
        dims = rtl_ports[name][1]
        if name in fills:
            connections.append("      .%s(%s)" % (name, fills[name]))
        elif dims:
            body += flat_map(name, direction, dims, width)
            connections.append("      .%s(%s_flat)" % (name, name))
        else:
            connections.append("      .%s(%s)" % (name, name))
    lines = [header, ""] + body + ["", "  %s_netlist u_netlist (" % unit,
                                   ",\n".join(connections), "  );", "", "endmodule", ""]
    with open(out_wrapper, "w") as stream:
        stream.write("\n".join(lines))


if __name__ == "__main__":
    main()
