#!/usr/bin/env python3
"""Summarize the synthesis reports of both builds and check the whole design against the clock.

Every run of make synth must have left its unit summary and the wall time of its two steps. A
missing file, a missing row or a line that cannot be read stops the script, and so does a whole
design with negative setup slack.
"""
import os
import re
import sys

BUILDS = ("small", "large")
HEADER = re.compile(r"^unit\s+instances\s+flops\s+cell area\s+macro area\s+worst slack\s+macros$")
ROW = re.compile(r"^(\S+)\s+(\d+)\s+(\d+)\s+([0-9.]+)\s+([0-9.]+)\s+(-?[0-9.]+|-)(?:\s\s(.*))?$")
TIME = re.compile(r"^(synthesis|timing) (\d+) s (make -C syn .+)$")


class ReportError(Exception):
    pass


def read_unit_lists():
    with open(os.path.join(os.path.dirname(os.path.abspath(__file__)), "units.mk")) as stream:
        text = stream.read().replace("\\\n", " ")
    lists = dict(re.findall(r"^(T[12]_UNITS) := (.*)$", text, re.M))
    if set(lists) != {"T1_UNITS", "T2_UNITS"}:
        raise ReportError("units.mk: no T1_UNITS or T2_UNITS")
    return lists["T1_UNITS"].split(), lists["T2_UNITS"].split()


def read_units(path):
    if not os.path.isfile(path):
        raise ReportError("missing report %s" % path)
    with open(path) as stream:
        lines = stream.read().splitlines()
    if not lines or not HEADER.match(lines[0]):
        raise ReportError("%s: no header line" % path)
    units = {}
    for line in lines[1:]:
        match = ROW.match(line)
        if not match:
            raise ReportError("%s: unparsed line: %s" % (path, line))
        name, cells, flops, area, macro_area, slack, macros = match.groups()
        units[name] = {
            "cells": int(cells), "flops": int(flops), "area": float(area),
            "macro_area": float(macro_area), "slack": None if slack == "-" else float(slack),
            "macros": macros or "",
        }
    if "(total)" not in units:
        raise ReportError("%s: no (total) row" % path)
    return units


def read_times(path):
    steps = {}
    for step in ("synthesis", "timing"):
        name = "%s.%s" % (path, step)
        if not os.path.isfile(name):
            raise ReportError("missing wall time %s" % name)
        with open(name) as stream:
            line = stream.read().strip()
        match = TIME.match(line)
        if not match or match.group(1) != step:
            raise ReportError("%s: unparsed line: %s" % (name, line))
        steps[step] = (int(match.group(2)), match.group(3))
    return steps


def read_instances(path):
    if not os.path.isfile(path):
        raise ReportError("missing instance list %s" % path)
    with open(path) as stream:
        names = stream.read().split()
    if not names:
        raise ReportError("%s: no instance" % path)
    return names


def run_paths(work, kind, unit, build):
    nick = "%s_%s" % ("cel_top" if kind == "top" else unit, build)
    base = os.path.join(work, kind, "%s", "asap7", nick, "base")
    return (os.path.join(base % "reports", "synth_units.txt"), os.path.join(base % "results"),
            os.path.join(work, "times", nick))


def slack_text(slack):
    return "-" if slack is None else "%+.1f" % slack


def print_units(title, units, names, engines=None):
    print("\n%s" % title)
    print("  %-34s %10s %8s %12s %12s %9s  %s" % ("unit", "instances", "flops", "cell area",
                                                  "macro area", "slack", "macros"))
    for name in names:
        if name not in units:
            raise ReportError("%s: no row for %s" % (title, name))
        row = units[name]
        if engines and name in engines:
            row = dict(engines[name], slack=row["slack"])
        print("  %-34s %10d %8d %12.1f %12.1f %9s  %s" % (
            name, row["cells"], row["flops"], row["area"], row["macro_area"],
            slack_text(row["slack"]), row["macros"]))


def summarize(work, build):
    t1_units, t2_units = read_unit_lists()
    runs = []
    unit_rows = {}
    for kind, units in (("t1", t1_units), ("t2", t2_units)):
        for unit in units:
            report, _, times = run_paths(work, kind, unit, build)
            unit_rows[unit] = read_units(report)["(total)"]
            runs.append((unit, read_times(times)))

    engines = {}
    for kind, engine in (("t1", "cel_t1_engine"), ("t2", "cel_t2_engine")):
        report, results, times = run_paths(work, kind, engine, build)
        units = read_units(report)
        names = read_instances(os.path.join(results, "unit_instances.txt"))
        runs.append((engine, read_times(times)))
        level = sorted(name for name in units if "/" not in name and name != "(total)")
        print_units("%s, %s build, units linked (worst slack in context)" % (engine, build),
                    units, ["(total)"] + level)
        engines[engine] = units

    print("\nunits alone, %s build" % build)
    for unit, row in unit_rows.items():
        print("  %-34s %10d %8d %12.1f %12.1f %9s" % (unit, row["cells"], row["flops"], row["area"],
                                                    row["macro_area"], slack_text(row["slack"])))

    report, results, times = run_paths(work, "top", "top", build)
    top = read_units(report)
    runs.append(("cel_top", read_times(times)))
    models = {}
    for name in read_instances(os.path.join(results, "unit_instances.txt")):
        if name not in top or "(model)" not in top[name]["macros"]:
            raise ReportError("%s: engine instance %s is not a timing model" % (report, name))
        engine = top[name]["macros"].split()[1]
        if engine not in engines:
            raise ReportError("%s: no engine report for %s" % (report, engine))
        models[name] = engines[engine]["(total)"]
    level = sorted(name for name in top if "/" not in name and name != "(total)")
    print_units("cel_top, %s build, engines as timing models" % build, top, ["(total)"] + level,
                models)

    total = dict(top["(total)"])
    for row in models.values():
        total["cells"] += row["cells"] - 1
        total["flops"] += row["flops"]
        total["area"] += row["area"]
        total["macro_area"] += row["macro_area"]
    slacks = [row["slack"] for row in top.values() if row["slack"] is not None]
    slacks += [units["(total)"]["slack"] for units in engines.values()]
    if None in slacks:
        raise ReportError("an engine run of the %s build has no timed endpoint" % build)
    worst = min(slacks)
    print("\nwhole design, %s build: %d instances, %d flip-flops, cell area %.1f um2, macro area "
          "%.1f um2, together %.1f um2, worst setup slack %s ps" % (
              build, total["cells"], total["flops"], total["area"], total["macro_area"],
              total["area"] + total["macro_area"], slack_text(worst)))

    print("\nruns, %s build" % build)
    for name, steps in runs:
        for step, (seconds, command) in steps.items():
            print("  %-18s %-9s %6d s  %s" % (name, step, seconds, command))
    return worst


def main():
    work, = sys.argv[1:]
    try:
        worst = {build: summarize(work, build) for build in BUILDS}
    except ReportError as error:
        sys.exit("FAIL: %s" % error)
    failed = [build for build, slack in worst.items() if slack < 0]
    if failed:
        sys.exit("FAIL: negative setup slack in the %s build" % " and ".join(failed))
    print("\nPASS: both builds meet the clock at the slow corner")


if __name__ == "__main__":
    main()
