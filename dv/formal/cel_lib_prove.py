#!/usr/bin/env python3
"""Run one library proof with SymbiYosys, or check that the proofs cover every width in use.

A proof writes its .sby file into its own folder under --dir and runs it. It prints PASS only
when sby ends with the PASS status. Any other status, an error, a time-out or a missing tool
prints FAIL with the verdict that was seen.

A harness given with --ok reads its unit with --ignore-assertions, because Yosys's slang frontend
rejects the implications that some units assert. Such a harness drives o_ok, and
cel_lib_proof_top.il asserts it.

The widths command binds cel_lib_width_probe.sv into the library units of both builds, collects
the parameters that slang reports, and fails when a unit given with --expect is used at a width
that has no proof.
"""
import argparse
import os
import re
import shutil
import subprocess
import sys
import time

HERE = os.path.dirname(os.path.abspath(__file__))
ROOT = os.path.dirname(os.path.dirname(HERE))


def sby_text(args):
    files = [os.path.join(ROOT, f) for f in args.files]
    names = [os.path.basename(f) for f in files]
    params = " ".join("-G %s" % p for p in args.param)
    defines = " ".join("-D %s" % d for d in args.define)
    sources = " ".join(n for n in names if not n.endswith(".il"))
    lines = ["[options]", "mode %s" % args.mode]
    if args.depth:
        lines.append("depth %d" % args.depth)
    lines += ["", "[engines]", args.engine, "", "[script]"]
    if args.ok:
        lines += [
            "read_slang --ignore-assertions %s %s %s --top %s" % (params, defines, sources,
                                                                  args.top),
            "rename %s cel_lib_proof" % args.top,
            "read_rtlil cel_lib_proof_top.il",
            "hierarchy -top cel_lib_proof_top",
        ]
        top = "cel_lib_proof_top"
    else:
        lines += ["read_slang %s %s %s --top %s" % (params, defines, sources, args.top),
                  "hierarchy -top %s" % args.top]
        top = args.top
    # undriven harness signals are free inputs
    lines += ["setundef -undriven -anyseq", "prep -top %s" % top,
              # a proof with no assertion would pass vacuously
              "select -assert-min %d t:$check t:$assert" % args.min_asserts, ""]
    lines += ["[files]"] + files
    if args.ok:
        lines.append(os.path.join(HERE, "cel_lib_proof_top.il"))
    return "\n".join(lines) + "\n"


def prove(args):
    for tool in ("sby", "yosys"):
        if shutil.which(tool) is None:
            print("FAIL: %s: %s not found" % (args.name, tool))
            return 1
    os.makedirs(args.dir, exist_ok=True)
    config = os.path.join(args.dir, args.name + ".sby")
    work = os.path.join(args.dir, args.name)
    with open(config, "w") as out:
        out.write(sby_text(args))
    start = time.time()
    try:
        run = subprocess.run(["sby", "-f", "-d", work, config], stdout=subprocess.PIPE,
                             stderr=subprocess.STDOUT, text=True, timeout=args.timeout)
        log = run.stdout
    except subprocess.TimeoutExpired as expired:
        log = expired.stdout or ""
        if isinstance(log, bytes):
            log = log.decode(errors="replace")
        with open(os.path.join(args.dir, args.name + ".log"), "w") as out:
            out.write(log)
        print("FAIL: %s: time-out after %d s" % (args.name, args.timeout))
        return 1
    seconds = time.time() - start
    with open(os.path.join(args.dir, args.name + ".log"), "w") as out:
        out.write(log)
    done = re.findall(r"DONE \((\w+), rc=(\d+)\)", log)
    verdict = done[-1][0] if done else "no verdict"
    if run.returncode == 0 and verdict == "PASS":
        how = args.mode if not args.depth else "%s, depth %d" % (args.mode, args.depth)
        print("PASS: %s: %s (%s) in %.0f s" % (args.name, args.engine, how, seconds))
        return 0
    reasons = [line.split("] ", 1)[-1] for line in log.splitlines()
               if "Assert failed" in line or "ERROR" in line or "failed assertion" in line]
    detail = "; ".join(reasons[:3])
    print("FAIL: %s: %s %s" % (args.name, verdict, detail))
    return 1


def widths(args):
    if shutil.which("slang") is None:
        print("FAIL: %s: slang not found" % args.name)
        return 1
    expected = {}
    for entry in args.expect:
        unit, _, values = entry.partition("=")
        expected[unit] = set(values.split())
    probe = os.path.join(HERE, "cel_lib_width_probe.sv")
    seen = {}
    for build in ("large", "small"):
        listing = os.path.join(ROOT, "rtl", "cel_%s.f" % build)
        run = subprocess.run(["slang", "-f", listing, probe, "--top", "cel_top"], cwd=ROOT,
                             stdout=subprocess.PIPE, stderr=subprocess.STDOUT, text=True)
        found = re.findall(r"cel_lib_width (\w+) (\S+)", run.stdout)
        if run.returncode != 0 or not found:
            print("FAIL: %s: slang could not elaborate the %s build" % (args.name, build))
            return 1
        for unit, value in found:
            seen.setdefault(unit, set()).add(value)
    missing = []
    for unit in sorted(set(seen) & set(expected)):
        for value in sorted(seen[unit] - expected[unit]):
            missing.append("%s %s" % (unit, value))
    for unit in sorted(set(expected) - set(seen)):
        missing.append("%s (not found in the design)" % unit)
    if missing:
        print("FAIL: %s: without a proof: %s" % (args.name, ", ".join(missing)))
        return 1
    print("PASS: %s: %s" % (args.name, "; ".join(
        "%s %s" % (u, " ".join(sorted(seen[u], key=int)))
        for u in sorted(expected))))
    return 0


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    sub = parser.add_subparsers(dest="command", required=True)
    run = sub.add_parser("prove")
    run.add_argument("name")
    run.add_argument("--top", required=True)
    run.add_argument("--files", nargs="+", required=True)
    run.add_argument("--param", action="append", default=[])
    run.add_argument("--define", action="append", default=[])
    run.add_argument("--engine", default="abc pdr")
    run.add_argument("--mode", default="prove", choices=("prove", "bmc"))
    run.add_argument("--depth", type=int, default=0)
    run.add_argument("--ok", action="store_true")
    run.add_argument("--min-asserts", type=int, default=1)
    run.add_argument("--timeout", type=int, default=600)
    run.add_argument("--dir", required=True)
    check = sub.add_parser("widths")
    check.add_argument("name")
    check.add_argument("--expect", action="append", default=[])
    args = parser.parse_args()
    sys.exit(prove(args) if args.command == "prove" else widths(args))


if __name__ == "__main__":
    main()
