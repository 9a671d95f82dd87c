#!/usr/bin/env python3
"""Covergroup bins, and line and branch points per RTL file, of the runs of each bench."""

import argparse
import collections
import os
import re
import shutil
import subprocess
import sys

TARGET = 90.0


class CoverageError(Exception):
    pass


def parse_point(text, path, number):
    fields = {}
    for item in text.split("\x01"):
        if not item:
            continue
        key, sep, value = item.partition("\x02")
        if not sep:
            raise CoverageError(f"{path}:{number}: field without a value: {item!r}")
        fields[key] = value
    for key in ("page", "t"):
        if key not in fields:
            raise CoverageError(f"{path}:{number}: point without {key}")
    return fields


def read_data(path):
    if not os.path.isfile(path):
        raise CoverageError(f"{path}: missing")
    points = []
    with open(path, encoding="utf-8", errors="strict") as handle:
        lines = handle.read().splitlines()
    if not lines or not lines[0].startswith("# SystemC::Coverage"):
        raise CoverageError(f"{path}: no coverage header")
    line_re = re.compile(r"^C '(.*)' (\d+)$")
    for number, line in enumerate(lines[1:], start=2):
        if not line.strip() or line.startswith("#"):
            continue
        match = line_re.match(line)
        if not match:
            raise CoverageError(f"{path}:{number}: unparsed line")
        points.append((parse_point(match.group(1), path, number), int(match.group(2))))
    if not points:
        raise CoverageError(f"{path}: no coverage point")
    return points


def read_waivers(path):
    waivers = []
    with open(path, encoding="utf-8") as handle:
        for number, line in enumerate(handle, start=1):
            line = line.strip()
            if not line or line.startswith("#"):
                continue
            parts = line.split(None, 3)
            if len(parts) < 4 or parts[0] not in ("bin", "code"):
                raise CoverageError(f"{path}:{number}: expected 'bin|code BUILDS POINT REASON'")
            kind, builds, point, reason = parts
            if len(reason.split()) < 3:
                raise CoverageError(f"{path}:{number}: waiver without a reason")
            waivers.append({"kind": kind, "builds": builds.split(","), "point": point,
                            "reason": reason, "where": f"{path}:{number}", "used": False})
    return waivers


def waiver_for(waivers, kind, build, name):
    for waiver in waivers:
        if waiver["kind"] != kind or ("all" not in waiver["builds"] and
                                      build not in waiver["builds"]):
            continue
        pattern = ".*".join(re.escape(part) for part in waiver["point"].split("*"))
        if re.fullmatch(pattern, name):
            waiver["used"] = True
            return waiver
    return None


def rtl_file(fields, root):
    name = fields.get("f", "")
    if os.path.isabs(name):
        name = os.path.relpath(name, root)
    return name if name.startswith("rtl/") else None


def report_build(build, points, waivers, root, out, kinds_seen):
    failures = []

    # covergroup bins, summed over instances
    bins = collections.OrderedDict()
    for fields, count in points:
        if not fields["page"].startswith("v_covergroup/"):
            continue
        name = fields.get("h", fields["page"])
        name = name.split(".", 1)[1] if name.startswith("cel_tb_top.") else name
        name = re.sub(r"^u_cov\.", "", name)
        bins[name] = bins.get(name, 0) + count
    out.append(f"== {build}: covergroup bins")
    if bins:
        kinds_seen.add("bin")
    hit = 0
    waived = 0
    for name in sorted(bins):
        count = bins[name]
        waiver = waiver_for(waivers, "bin", build, name) if count == 0 else None
        if count:
            hit += 1
            note = ""
        elif waiver:
            waived += 1
            note = f"  waived: {waiver['reason']}"
        else:
            note = "  GAP"
            failures.append(f"{build}: bin {name} not hit")
        out.append(f"{count:>10}  {name}{note}")
    counted = len(bins) - waived
    percent = 100.0 * hit / counted if counted else 0.0
    out.append(f"bins {len(bins)}, hit {hit}, waived {waived}, gaps {counted - hit}, "
               f"{percent:.1f}% of the bins not waived")
    out.append("")

    # line and branch points, a point counting as hit when any instance hits it
    code = {}
    for fields, count in points:
        kind = fields["page"].split("/", 1)[0]
        if kind not in ("v_line", "v_branch"):
            continue
        name = rtl_file(fields, root)
        if name is None:
            continue
        key = (name, int(fields.get("l", 0)), fields.get("n", ""), fields.get("o", ""), kind)
        code[key] = code.get(key, 0) + count
    rows = collections.defaultdict(lambda: [0, 0, 0, 0, 0])
    for (name, line, _column, comment, kind), count in sorted(code.items()):
        point = f"{name}:{line}"
        row = rows[name]
        if count == 0:
            waiver = waiver_for(waivers, "code", build, point)
            if waiver:
                row[4] += 1
                continue
        index = 0 if kind == "v_line" else 2
        row[index + 1] += 1
        if count:
            row[index] += 1
        else:
            out_gap = f"  not hit: {point} {comment}"
            rows[name].append(out_gap)
    out.append(f"== {build}: lines and branches per RTL file")
    if not rows:
        failures.append(f"{build}: no line or branch point of the RTL in the data")
    else:
        kinds_seen.add("code")
    out.append(f"{'file':<44} {'lines':>13} {'%':>6} {'branches':>13} {'%':>6} {'waived':>6}")
    totals = [0, 0, 0, 0, 0]
    gaps = []
    for name in sorted(rows):
        row = rows[name]
        for i in range(5):
            totals[i] += row[i]
        line_pct = 100.0 * row[0] / row[1] if row[1] else 100.0
        branch_pct = 100.0 * row[2] / row[3] if row[3] else 100.0
        out.append(f"{name:<44} {row[0]:>6}/{row[1]:<6} {line_pct:>6.1f} "
                   f"{row[2]:>6}/{row[3]:<6} {branch_pct:>6.1f} {row[4]:>6}")
        gaps.extend(row[5:])
    line_pct = 100.0 * totals[0] / totals[1] if totals[1] else 0.0
    branch_pct = 100.0 * totals[2] / totals[3] if totals[3] else 0.0
    out.append(f"{'total':<44} {totals[0]:>6}/{totals[1]:<6} {line_pct:>6.1f} "
               f"{totals[2]:>6}/{totals[3]:<6} {branch_pct:>6.1f} {totals[4]:>6}")
    out.append("")
    out.append(f"== {build}: points not hit and not waived")
    out.extend(gaps)
    out.append("")
    if line_pct < TARGET:
        failures.append(f"{build}: line coverage {line_pct:.1f}%, target {TARGET:.0f}%")
    if branch_pct < TARGET:
        failures.append(f"{build}: branch coverage {branch_pct:.1f}%, target {TARGET:.0f}%")
    summary = (f"{build}: bins {hit}/{counted} hit ({waived} waived), lines {line_pct:.1f}%, "
               f"branches {branch_pct:.1f}%")
    return failures, summary


def bench_runs(directory):
    """Data files of the runs of a bench folder: one per test log."""
    if not os.path.isdir(directory):
        raise CoverageError(f"{directory}: no bench folder")
    logs = sorted(name for name in os.listdir(directory)
                  if name.endswith(".log") and name != "build.log" and
                  not name.endswith((".enc.log", ".nand.log", ".job.log", ".trk.log")))
    if not logs:
        raise CoverageError(f"{directory}: no test has run")
    runs = [os.path.join(directory, name[:-4] + ".cov.dat") for name in logs]
    for run in runs:
        if not os.path.isfile(run):
            raise CoverageError(f"{run}: missing, its test ran")
    return runs


def merge(runs, merged):
    tool = shutil.which("verilator_coverage")
    if tool is None:
        raise CoverageError("verilator_coverage not found")
    result = subprocess.run([tool, "--write", merged] + runs, capture_output=True, text=True)
    if result.returncode != 0:
        raise CoverageError(f"verilator_coverage: {result.stderr.strip()[-400:]}")


def main():
    parser = argparse.ArgumentParser(description="coverage report of the bench runs")
    parser.add_argument("--bench", action="append", required=True, help="NAME=FOLDER")
    parser.add_argument("--waivers", required=True)
    parser.add_argument("--out", required=True)
    parser.add_argument("--root", default=".")
    args = parser.parse_args()
    root = os.path.abspath(args.root)

    out = []
    failures = []
    summaries = []
    try:
        waivers = read_waivers(args.waivers)
        names = []
        kinds_seen = set()
        for spec in args.bench:
            name, sep, directory = spec.partition("=")
            if not sep:
                raise CoverageError(f"--bench {spec}: expected NAME=FOLDER")
            names.append(name)
            runs = bench_runs(directory)
            for run in runs:
                read_data(run)
            merged = os.path.join(directory, "merged.cov")
            merge(runs, merged)
            out.append(f"== {name}: {len(runs)} runs merged into {merged}")
            out.extend(f"   {os.path.basename(run)}" for run in runs)
            out.append("")
            build_failures, summary = report_build(name, read_data(merged), waivers, root, out,
                                                  kinds_seen)
            failures.extend(build_failures)
            summaries.append(summary)
        for waiver in waivers:
            reported = "all" in waiver["builds"] or set(waiver["builds"]) <= set(names)
            if reported and waiver["kind"] in kinds_seen and not waiver["used"]:
                failures.append(f"{waiver['where']}: waiver matches nothing: {waiver['point']}")
    except (CoverageError, OSError, UnicodeDecodeError) as error:
        print(f"FAIL: coverage: {error}")
        return 1

    os.makedirs(os.path.dirname(os.path.abspath(args.out)), exist_ok=True)
    with open(args.out, "w", encoding="utf-8") as handle:
        handle.write("\n".join(out + ["== summary"] + summaries + failures) + "\n")
    for summary in summaries:
        print(summary)
    print(f"report {args.out}")
    if failures:
        for failure in failures[:40]:
            print(f"FAIL: coverage: {failure}")
        if len(failures) > 40:
            print(f"FAIL: coverage: {len(failures) - 40} more in the report")
        return 1
    print("PASS: coverage")
    return 0


if __name__ == "__main__":
    sys.exit(main())
