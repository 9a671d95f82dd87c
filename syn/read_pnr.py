#!/usr/bin/env python3
"""Summarize the layouts of the named units and check each against sign-off.

Every unit must have its sign-off summary, the detailed router's log and the wall time of both
steps. A missing file, a missing line or a line that cannot be read fails the unit, and so do
negative setup or hold slack at either corner (WC or BC), a routing violation, a net that is
unrouted, not extracted or open, and an unplaced macro. Every unit named is read.
"""
import os
import re
import sys

FIELDS = (
    ("instances", int), ("macros", int), ("unplaced macros", int), ("cell area", float),
    ("macro area", float), ("core area", float), ("utilization", float), ("setup WC", float),
    ("setup WC failing", int), ("hold BC", float), ("hold BC failing", int), ("setup BC", float),
    ("hold WC", float), ("power WC", float), ("unrouted nets", int), ("unextracted nets", int),
    ("open nets", int),
)
SLACKS = (("setup", "WC"), ("hold", "BC"), ("setup", "BC"), ("hold", "WC"))
NETS = ("unrouted", "unextracted", "open")
NUMBER = r"(-?[0-9]+(?:\.[0-9]+)?)"
VIOLATIONS = re.compile(r"Number of violations = (\d+)")
TIME = re.compile(r"^(layout|signoff) (\d+) s (make -C syn .+)$")


class ReportError(Exception):
    pass


def read_summary(path):
    if not os.path.isfile(path):
        raise ReportError("missing report %s" % path)
    values = {}
    with open(path) as stream:
        for line in stream.read().splitlines():
            match = re.match(r"^([a-zA-Z ]+?) %s$" % NUMBER, line)
            if not match or match.group(1) not in dict(FIELDS):
                raise ReportError("%s: unparsed line: %s" % (path, line))
            if match.group(1) in values:
                raise ReportError("%s: repeated line: %s" % (path, line))
            values[match.group(1)] = dict(FIELDS)[match.group(1)](match.group(2))
    for name, _ in FIELDS:
        if name not in values:
            raise ReportError("%s: no %s line" % (path, name))
    return values


def read_violations(path):
    if not os.path.isfile(path):
        raise ReportError("missing router log %s" % path)
    with open(path) as stream:
        counts = VIOLATIONS.findall(stream.read())
    if not counts:
        raise ReportError("%s: no violation count" % path)
    return int(counts[-1])


def read_time(path):
    if not os.path.isfile(path):
        raise ReportError("missing wall time %s" % path)
    with open(path) as stream:
        line = stream.read().strip()
    match = TIME.match(line)
    if not match:
        raise ReportError("%s: unparsed line: %s" % (path, line))
    return int(match.group(2)), match.group(3)


def summarize(work, times, nick):
    row = read_summary(os.path.join(work, "reports", "asap7", nick, "base", "pnr_summary.txt"))
    row["drc"] = read_violations(os.path.join(work, "logs", "asap7", nick, "base", "5_2_route.log"))
    row["layout"], row["command"] = read_time(os.path.join(times, nick + ".layout"))
    row["signoff"], _ = read_time(os.path.join(times, nick + ".signoff"))
    faults = []
    for check, corner in SLACKS:
        slack = row["%s %s" % (check, corner)]
        if slack < 0:
            faults.append("%s %+.1f ps at %s" % (check, slack, corner))
    for kind in NETS:
        if row["%s nets" % kind]:
            faults.append("%d %s nets" % (row["%s nets" % kind], kind))
    if row["drc"]:
        faults.append("%d routing violations" % row["drc"])
    if row["unplaced macros"]:
        faults.append("%d unplaced macros" % row["unplaced macros"])
    return row, faults


def main():
    if len(sys.argv) < 4:
        sys.exit("usage: read_pnr.py WORK TIMES UNIT...")
    work, times, units = sys.argv[1], sys.argv[2], sys.argv[3:]
    header = "%-24s %9s %6s %8s %10s %10s %6s %9s %9s %9s %9s %5s %8s %11s %5s %10s %8s  %s" % (
        "unit", "instances", "macros", "unplaced", "cell area", "macro area", "util", "setup WC",
        "hold BC", "setup BC", "hold WC", "drc", "unrouted", "unextracted", "open", "power mW",
        "layout", "command")
    print(header)
    failed = []
    for unit in units:
        try:
            row, faults = summarize(work, times, unit)
        except ReportError as error:
            print("%-24s %s" % (unit, "no layout"))
            failed.append("%s: %s" % (unit, error))
            continue
        print(("%-24s %9d %6d %8d %10.1f %10.1f %5.1f%% %+9.1f %+9.1f %+9.1f %+9.1f %5d %8d "
               "%11d %5d %10.3f %7ds  %s") % (
            unit, row["instances"], row["macros"], row["unplaced macros"], row["cell area"],
            row["macro area"], row["utilization"], row["setup WC"], row["hold BC"],
            row["setup BC"], row["hold WC"], row["drc"], row["unrouted nets"],
            row["unextracted nets"], row["open nets"], row["power WC"],
            row["layout"] + row["signoff"], row["command"]))
        failed += ["%s: %s" % (unit, fault) for fault in faults]
    for fault in failed:
        print("FAIL: %s" % fault)
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
