#!/usr/bin/env python3
"""Run make test targets in parallel and summarize them.

A target passes when make exits 0 and its log holds a line starting with "PASS:" and none
starting with "FAIL:". Targets named in the known-failures file still run; their failures are
reported but do not make the run fail.

Each --prebuild is made once, before the --after targets that follow it on the command line.
The prebuilds run one after another in the order given, because they share the bench lock. A
free worker takes a ready prebuild first, then the ready target with the longest duration in the
--durations table, and a target missing from the table before any listed one. The wall time of
every target is written to durations.txt in the log folder in the table's format.
"""
import argparse
import os
import signal
import subprocess
import sys
import threading
import time


def read_known(path):
    known = {}
    if path and os.path.exists(path):
        for line in open(path):
            line = line.strip()
            if line and not line.startswith("#"):
                name, _, reason = line.partition(" ")
                known[name] = reason.strip()
    return known


def read_durations(path):
    durations = {}
    if path and os.path.exists(path):
        for line in open(path):
            fields = line.split()
            if len(fields) == 2 and not line.startswith("#"):
                durations[fields[0]] = float(fields[1])
    return durations


def judge(rc, lines):
    """Return (passed, reason) for a target's exit code and log lines; the mutant runner uses it too."""
    fails = [l for l in lines if l.startswith("FAIL:")]
    if rc == 0 and not fails and any(l.startswith("PASS:") for l in lines):
        return True, ""
    if fails:
        return False, fails[0]
    return False, "exit 0, no PASS line" if rc == 0 else "exit %d" % rc


def run(target, log_dir, limit):
    log = os.path.join(log_dir, target + ".log")
    start = time.time()
    with open(log, "w") as out:
        proc = subprocess.Popen(["make", "--no-print-directory", target], stdout=out,
                                stderr=subprocess.STDOUT, start_new_session=True)
        try:
            rc = proc.wait(timeout=limit)
        except subprocess.TimeoutExpired:
            # the simulator runs below make, so the whole group goes
            os.killpg(proc.pid, signal.SIGKILL)
            proc.wait()
            return False, "wall-clock limit of %d s" % limit, time.time() - start, log
    passed, reason = judge(rc, open(log, errors="replace").read().splitlines())
    return passed, reason, time.time() - start, log


def build(target, log_dir):
    log = os.path.join(log_dir, target + ".log")
    start = time.time()
    with open(log, "w") as out:
        rc = subprocess.call(["make", "--no-print-directory", target], stdout=out,
                             stderr=subprocess.STDOUT)
    return rc == 0, "exit %d" % rc, time.time() - start, log


class Job:
    def __init__(self, name, is_build, needs, estimate, order):
        self.name = name
        self.is_build = is_build
        self.needs = needs
        self.estimate = estimate
        self.order = order


def plan(argv, durations):
    """Return the jobs of the command line: targets, then --prebuild/--after groups."""
    jobs = []
    prebuild = None
    for order, (kind, name) in enumerate(argv):
        if kind == "prebuild":
            prebuild = Job(name, True, prebuild, 0.0, order)
            jobs.append(prebuild)
            continue
        # unmeasured targets go first, in command-line order
        estimate = durations.get(name, float("inf"))
        jobs.append(Job(name, False, prebuild if kind == "after" else None, estimate, order))
    return jobs


class OrderedArgs(argparse.Action):
    def __call__(self, parser, namespace, values, option_string=None):
        items = getattr(namespace, "sequence", None) or []
        if self.dest == "prebuild":
            items.append(("prebuild", values))
        else:
            items += [(self.dest, v) for v in values]
        namespace.sequence = items


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("-j", type=int, default=os.cpu_count())
    parser.add_argument("--known")
    parser.add_argument("--durations", help="table of target and seconds, read for the order")
    parser.add_argument("--log-dir", default="build/logs")
    parser.add_argument("--limit", type=int, default=1200, help="wall-clock seconds per target")
    parser.add_argument("--prebuild", action=OrderedArgs,
                        help="make target built before the --after targets that follow it")
    parser.add_argument("--after", nargs="*", action=OrderedArgs,
                        help="targets that start only once the preceding prebuild has been made")
    parser.add_argument("--targets", nargs="*", action=OrderedArgs)
    args = parser.parse_args()
    sequence = getattr(args, "sequence", None) or []
    jobs = plan(sequence, read_durations(args.durations))
    tests = [j for j in jobs if not j.is_build]
    if not tests:
        print("FAIL: no test targets")
        print("tests: 0 passed, 1 failed")
        return 1
    os.makedirs(args.log_dir, exist_ok=True)
    known = read_known(args.known)

    lock = threading.Condition()
    waiting = list(jobs)
    outcome = {}
    results = []
    times = {}

    def report(job, passed, reason, secs, log):
        if log:
            times[job.name] = secs
        if job.is_build:
            tag = "BUILT" if passed else "FAIL"
        else:
            tag = "PASS" if passed else ("KNOWN" if job.name in known else "FAIL")
        if not (job.is_build and passed):
            results.append((job.name, passed, reason))
        print("%s: %s (%.0f s)%s" % (tag, job.name, secs, "" if passed else " " + reason),
              flush=True)
        if not passed and log:
            sys.stdout.write("".join(open(log, errors="replace").readlines()[-20:]))

    def pick():
        """Next job to start, or None; called with the lock held."""
        ready = [j for j in waiting if j.needs is None or j.needs.name in outcome]
        if not ready:
            return None
        builds = [j for j in ready if j.is_build]
        if builds:
            return builds[0]
        return max(ready, key=lambda j: (j.estimate, -j.order))

    def worker():
        while True:
            with lock:
                while True:
                    if not waiting:
                        return
                    job = pick()
                    if job is not None:
                        waiting.remove(job)
                        break
                    lock.wait()
                made = job.needs is None or job.is_build or outcome[job.needs.name]
            if job.is_build:
                passed, reason, secs, log = build(job.name, args.log_dir)
            elif made:
                passed, reason, secs, log = run(job.name, args.log_dir, args.limit)
            else:
                passed, reason, secs, log = False, "%s failed" % job.needs.name, 0.0, None
            with lock:
                if job.is_build:
                    outcome[job.name] = passed
                report(job, passed, reason, secs, log)
                lock.notify_all()

    threads = [threading.Thread(target=worker) for _ in range(max(1, args.j))]
    for thread in threads:
        thread.start()
    for thread in threads:
        thread.join()

    ranked = sorted(times.items(), key=lambda item: -item[1])
    print("wall time per target, longest first:")
    for name, secs in ranked:
        print("  %-32s %6.0f s" % (name, secs))
    with open(os.path.join(args.log_dir, "durations.txt"), "w") as out:
        out.write("# generated by dv/run_tests.py: wall seconds of each target of one run, "
                  "longest first\n")
        for name, secs in ranked:
            out.write("%s %.0f\n" % (name, secs))

    failed = [t for t, p, _ in results if not p]
    unexpected = [t for t in failed if t not in known]
    for t, p, _ in results:
        if p and t in known:
            print("note: %s passes but is listed as a known failure" % t)
    if failed and not unexpected:
        print("known failures, listed in %s: %s" % (args.known, " ".join(failed)))
    print("tests: %d passed, %d failed" % (len(results) - len(failed), len(failed)))
    return 1 if unexpected else 0


if __name__ == "__main__":
    sys.exit(main())
