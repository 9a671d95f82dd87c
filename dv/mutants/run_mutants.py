#!/usr/bin/env python3
"""Apply each row of the mutant table to a copy of the tree and run the test named for it.

A row is killed when its test fails at run time with a non-zero exit: a FAIL line, a failed
assertion or the testbench's cycle watchdog. A build error, a wall-clock time-out or a line that
no longer matches is reported as such and is never a kill. A mutant survives when the test runner
would pass its test, and a survivor passes only when waivers.txt waives it or equivalent.txt names
the make target of a tool proof that it is equivalent. Only the named test is built, in the
copy's own build folder.
"""
import argparse
import concurrent.futures
import os
import shutil
import subprocess
import sys
import time

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), ".."))
from run_tests import judge, read_durations, read_known, wait_cpu  # noqa: E402

WALL_LIMIT = 1800
RUNTIME_FAILURE = ("FAIL:", "Assertion failed", "watchdog", "$fatal")


def load(table):
    rows = []
    for line in open(table):
        if line.strip() and not line.startswith("#"):
            fields = line.rstrip("\n").split("\t")
            rows.append(dict(zip(["id", "file", "line", "old", "new", "test", "kind"], fields)))
    return rows


def verdict(rc, text):
    passed, _ = judge(rc, text.splitlines())
    if passed:
        return "SURVIVED"
    if "Exiting due to" in text and "PASS:" not in text and "FAIL:" not in text:
        return "BUILD-ERROR"
    if rc != 0 and any(mark in text for mark in RUNTIME_FAILURE):
        return "KILLED"
    return "NO-VERDICT"


def run(row, root, jobs):
    start = time.time()
    result, cpu = apply_and_test(row, root, jobs)
    return row, result, time.time() - start, cpu


def apply_and_test(row, root, jobs):
    work = os.path.join(root, "m" + row["id"])
    shutil.rmtree(work, ignore_errors=True)
    os.makedirs(work)
    skip = shutil.ignore_patterns("build", "__pycache__")
    for item in ["rtl", "dv"]:
        shutil.copytree(item, os.path.join(work, item), ignore=skip)
    shutil.copy("Makefile", os.path.join(work, "Makefile"))

    path = os.path.join(work, row["file"])
    lines = open(path).read().split("\n")
    number = int(row["line"]) - 1
    if number >= len(lines) or lines[number].strip() != row["old"]:
        return "LINE-GONE", 0.0
    indent = lines[number][:len(lines[number]) - len(lines[number].lstrip())]
    lines[number] = indent + row["new"]
    open(path, "w").write("\n".join(lines))

    log = os.path.join(work, "mutant.log")
    with open(log, "w") as out:
        proc = subprocess.Popen(["make", "--no-print-directory", "BUILD=build",
                                 "JOBS=%d" % jobs, row["test"]],
                                cwd=work, stdout=out, stderr=subprocess.STDOUT,
                                start_new_session=True)
        rc, cpu, ended = wait_cpu(proc, WALL_LIMIT)
    if ended:
        return "TIMEOUT", cpu
    result = verdict(rc, open(log, errors="replace").read())

    # the log stays for reading, the objects go
    shutil.rmtree(os.path.join(work, "build"), ignore_errors=True)
    return result, cpu


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("table")
    parser.add_argument("-j", type=int, default=os.cpu_count())
    parser.add_argument("--root", default="build/mutants")
    parser.add_argument("--durations", help="table of target and seconds, read for the order")
    parser.add_argument("--known", help="known failures; a row on a listed test is not run")
    parser.add_argument("--pending", help="rows left out of the run, each with its reason")
    parser.add_argument("--ids", nargs="+", default=[], metavar="ID",
                        help="run only these rows, each an id or a range such as 74-85")
    parser.add_argument("--list", help="run only the rows whose ids start the lines of this file")
    args = parser.parse_args()
    rows = load(args.table)
    wanted = set()
    for item in args.ids:
        first, _, last = item.partition("-")
        wanted.update(str(i) for i in range(int(first), int(last or first) + 1))
    if args.list:
        listed = [l.split()[0] for l in open(args.list) if l.strip() and not l.startswith("#")]
        missing = sorted(set(listed) - {r["id"] for r in rows}, key=int)
        if missing:
            print("FAIL: rows %s of %s are not in the table" % (" ".join(missing), args.list))
            return 1
        wanted.update(listed)
    if args.ids or args.list:
        rows = [r for r in rows if r["id"] in wanted]
    if not rows:
        print("FAIL: no row of the mutant table is selected")
        return 1
    waived = set()
    waiver_file = os.path.join(os.path.dirname(args.table), "waivers.txt")
    if os.path.exists(waiver_file):
        waived = {l.split()[0] for l in open(waiver_file) if l.strip() and not l.startswith("#")}
    # a survivor that a tool proof shows equivalent passes; the proofs are make targets of their own
    proved = {}
    proof_file = os.path.join(os.path.dirname(args.table), "equivalent.txt")
    if os.path.exists(proof_file):
        proved = {l.split()[0]: l.split()[1] for l in open(proof_file)
                  if l.strip() and not l.startswith("#")}
    os.makedirs(args.root, exist_ok=True)

    # a test that fails unmutated cannot kill a row, so its rows are reported and left out
    known = read_known(args.known) if args.known else {}
    for row in [r for r in rows if r["test"] in known]:
        print("SKIP: mutant %s %s:%s not run, its test %s is a listed known failure"
              % (row["id"], row["file"], row["line"], row["test"]), flush=True)
    skipped = sum(1 for r in rows if r["test"] in known)
    rows = [r for r in rows if r["test"] not in known]

    # rows not yet run, or surviving without a test, are named with their reason and not run
    pending = {}
    if args.pending:
        for line in open(args.pending):
            if line.strip() and not line.startswith("#"):
                first, _, reason = line.strip().partition(" ")
                ids = first.partition("-")
                for i in range(int(ids[0]), int(ids[2] or ids[0]) + 1):
                    pending[str(i)] = reason
    for row in [r for r in rows if r["id"] in pending]:
        print("SKIP: mutant %s %s:%s not run: %s" % (row["id"], row["file"], row["line"],
                                                    pending[row["id"]]), flush=True)
    skipped += sum(1 for r in rows if r["id"] in pending)
    rows = [r for r in rows if r["id"] not in pending]

    # Every copy compiles through the tree's own compile cache, so a row builds only the C++
    # files that its changed line alters and spends most of its time in one-thread verilation
    # and simulation. One row per job therefore keeps the cores busy.
    os.environ.setdefault("CCACHE_DIR", os.path.abspath(os.path.join("build", "ccache")))
    # rows on the longest tests start first, so that no long row is left to run alone at the end
    durations = read_durations(args.durations)
    order = sorted(rows, key=lambda r: -durations.get(r["test"], 0.0))
    bad = 0
    total = 0.0
    with concurrent.futures.ThreadPoolExecutor(max_workers=max(1, args.j)) as pool:
        for row, result, secs, cpu in pool.map(lambda r: run(r, args.root, 2), order):
            total += cpu
            ok = result == "KILLED" or (result == "SURVIVED" and
                                        (row["id"] in waived or row["id"] in proved))
            if result == "SURVIVED" and row["id"] in proved:
                result += ", proved equivalent by make " + proved[row["id"]]
            elif result == "SURVIVED" and row["id"] in waived:
                result += ", waived"
            bad += 0 if ok else 1
            print("%s: mutant %s %s:%s %s (%s, %.0f s, %.0f CPU s)" % (
                "PASS" if ok else "FAIL", row["id"], row["file"], row["line"], result,
                row["test"], secs, cpu), flush=True)
    print("mutants: %d passed, %d failed, %d not run, %.0f CPU s" % (len(rows) - bad, bad,
                                                                   skipped, total))
    return 1 if bad else 0


if __name__ == "__main__":
    sys.exit(main())
