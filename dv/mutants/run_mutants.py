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


def select(table, ids, listed_file, known_file, pending_file):
    """Return the rows to run and the rows left out, each left-out row with its SKIP line, or
    raise ValueError with a FAIL line."""
    rows = load(table)
    wanted = set()
    for item in ids:
        first, _, last = item.partition("-")
        wanted.update(str(i) for i in range(int(first), int(last or first) + 1))
    if listed_file:
        listed = [l.split()[0] for l in open(listed_file) if l.strip() and not l.startswith("#")]
        missing = sorted(set(listed) - {r["id"] for r in rows}, key=int)
        if missing:
            raise ValueError("FAIL: rows %s of %s are not in the table"
                             % (" ".join(missing), listed_file))
        wanted.update(listed)
    if ids or listed_file:
        rows = [r for r in rows if r["id"] in wanted]
    if not rows:
        raise ValueError("FAIL: no row of the mutant table is selected")

    # a test that fails unmutated cannot kill a row, so its rows are reported and left out
    known = read_known(known_file) if known_file else {}
    skips = ["SKIP: mutant %s %s:%s not run, its test %s is a listed known failure"
             % (r["id"], r["file"], r["line"], r["test"]) for r in rows if r["test"] in known]
    rows = [r for r in rows if r["test"] not in known]

    # rows not yet run, or surviving without a test, are named with their reason and not run
    pending = {}
    if pending_file:
        for line in open(pending_file):
            if line.strip() and not line.startswith("#"):
                first, _, reason = line.strip().partition(" ")
                bounds = first.partition("-")
                for i in range(int(bounds[0]), int(bounds[2] or bounds[0]) + 1):
                    pending[str(i)] = reason
    skips += ["SKIP: mutant %s %s:%s not run: %s" % (r["id"], r["file"], r["line"],
                                                      pending[r["id"]])
              for r in rows if r["id"] in pending]
    rows = [r for r in rows if r["id"] not in pending]
    return rows, skips


class Grader:
    """Pass or fail of a row's result, with the waivers and equivalence proofs of its table."""

    def __init__(self, table):
        folder = os.path.dirname(table)
        self.waived = set()
        waiver_file = os.path.join(folder, "waivers.txt")
        if os.path.exists(waiver_file):
            self.waived = {l.split()[0] for l in open(waiver_file)
                           if l.strip() and not l.startswith("#")}
        # a survivor that a tool proof shows equivalent passes; the proofs are make targets
        self.proved = {}
        proof_file = os.path.join(folder, "equivalent.txt")
        if os.path.exists(proof_file):
            self.proved = {l.split()[0]: l.split()[1] for l in open(proof_file)
                           if l.strip() and not l.startswith("#")}

    def line(self, row, result, secs, cpu):
        """Return whether the row passes and its report line."""
        ok = result == "KILLED" or (result == "SURVIVED" and
                                    (row["id"] in self.waived or row["id"] in self.proved))
        if result == "SURVIVED" and row["id"] in self.proved:
            result += ", proved equivalent by make " + self.proved[row["id"]]
        elif result == "SURVIVED" and row["id"] in self.waived:
            result += ", waived"
        return ok, "%s: mutant %s %s:%s %s (%s, %.0f s, %.0f CPU s)" % (
            "PASS" if ok else "FAIL", row["id"], row["file"], row["line"], result, row["test"],
            secs, cpu)


def summary(rows, bad, skipped, total):
    return "mutants: %d passed, %d failed, %d not run, %.0f CPU s" % (len(rows) - bad, bad,
                                                                    skipped, total)


def use_tree_cache():
    # Every copy compiles through the tree's own compile cache, so a row builds only the C++
    # files that its changed line alters and spends most of its time in one-thread verilation
    # and simulation. One row per job therefore keeps the cores busy.
    os.environ.setdefault("CCACHE_DIR", os.path.abspath(os.path.join("build", "ccache")))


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
    try:
        rows, skips = select(args.table, args.ids, args.list, args.known, args.pending)
    except ValueError as error:
        print(error)
        return 1
    for line in skips:
        print(line, flush=True)
    grader = Grader(args.table)
    os.makedirs(args.root, exist_ok=True)
    use_tree_cache()

    # rows on the longest tests start first, so that no long row is left to run alone at the end
    durations = read_durations(args.durations)
    order = sorted(rows, key=lambda r: -durations.get(r["test"], 0.0))
    bad = 0
    total = 0.0
    with concurrent.futures.ThreadPoolExecutor(max_workers=max(1, args.j)) as pool:
        for row, result, secs, cpu in pool.map(lambda r: run(r, args.root, 2), order):
            total += cpu
            ok, line = grader.line(row, result, secs, cpu)
            bad += 0 if ok else 1
            print(line, flush=True)
    print(summary(rows, bad, len(skips), total))
    return 1 if bad else 0


if __name__ == "__main__":
    sys.exit(main())
