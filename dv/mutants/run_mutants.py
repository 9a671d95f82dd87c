#!/usr/bin/env python3
"""Apply each row of the mutant table to a copy of the tree and run the test named for it.

A row is killed when its test fails at run time: a FAIL line, a failed assertion or the
testbench's cycle watchdog. A build error, a wall-clock time-out or a line that no longer matches
is reported as such and is never a kill.
"""
import argparse
import concurrent.futures
import os
import shutil
import subprocess
import sys

WALL_LIMIT = 900


def load(table):
    rows = []
    for line in open(table):
        if line.strip() and not line.startswith("#"):
            fields = line.rstrip("\n").split("\t")
            rows.append(dict(zip(["id", "file", "line", "old", "new", "test", "kind"], fields)))
    return rows


def run(row, root):
    work = os.path.join(root, "m" + row["id"])
    shutil.rmtree(work, ignore_errors=True)
    os.makedirs(work)
    for item in ["rtl", "dv", "Makefile"]:
        src = item
        if os.path.isdir(src):
            shutil.copytree(src, os.path.join(work, item))
        else:
            shutil.copy(src, os.path.join(work, item))
    path = os.path.join(work, row["file"])
    lines = open(path).read().split("\n")
    number = int(row["line"]) - 1
    if number >= len(lines) or lines[number].strip() != row["old"]:
        return row, "LINE-GONE"
    indent = lines[number][:len(lines[number]) - len(lines[number].lstrip())]
    lines[number] = indent + row["new"]
    open(path, "w").write("\n".join(lines))
    log = os.path.join(work, "mutant.log")
    try:
        with open(log, "w") as out:
            rc = subprocess.call(["make", "--no-print-directory", "BUILD=build", row["test"]],
                                 cwd=work, stdout=out, stderr=subprocess.STDOUT,
                                 timeout=WALL_LIMIT)
    except subprocess.TimeoutExpired:
        return row, "TIMEOUT"
    text = open(log, errors="replace").read()
    if "Exiting due to" in text and "PASS:" not in text and "FAIL:" not in text:
        return row, "BUILD-ERROR"
    # benches print FAIL: on a mismatch and may still exit 0; a failed assertion stops with rc != 0
    if "FAIL:" in text or (rc != 0 and ("Assertion failed" in text or "watchdog" in text
                                        or "$fatal" in text or "%Error" in text)):
        return row, "KILLED"
    if rc == 0:
        return row, "SURVIVED"
    return row, "NO-VERDICT"


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("table")
    parser.add_argument("-j", type=int, default=os.cpu_count())
    parser.add_argument("--root", default="build/mutants")
    args = parser.parse_args()
    rows = load(args.table)
    if not rows:
        print("FAIL: mutant table is empty")
        return 1
    waived = set()
    waiver_file = os.path.join(os.path.dirname(args.table), "waivers.txt")
    if os.path.exists(waiver_file):
        waived = {l.split()[0] for l in open(waiver_file) if l.strip() and not l.startswith("#")}
    os.makedirs(args.root, exist_ok=True)
    bad = 0
    with concurrent.futures.ThreadPoolExecutor(max_workers=max(1, args.j // 2)) as pool:
        for row, verdict in pool.map(lambda r: run(r, args.root), rows):
            ok = verdict == "KILLED" or (verdict == "SURVIVED" and row["id"] in waived)
            bad += 0 if ok else 1
            print("%s: mutant %s %s:%s %s (%s)" % ("PASS" if ok else "FAIL", row["id"],
                  row["file"], row["line"], verdict, row["test"]), flush=True)
    print("mutants: %d passed, %d failed" % (len(rows) - bad, bad))
    return 1 if bad else 0


if __name__ == "__main__":
    sys.exit(main())
