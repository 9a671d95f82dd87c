#!/usr/bin/env python3
"""Run make test targets in parallel and summarize them.

A target passes when make exits 0 and its log holds a line starting with "PASS:" and none
starting with "FAIL:". Targets named in the known-failures file still run; their failures are
reported but do not make the run fail.
"""
import argparse
import concurrent.futures
import os
import signal
import subprocess
import sys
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
            return target, False, "wall-clock limit of %d s" % limit, time.time() - start, log
    passed, reason = judge(rc, open(log, errors="replace").read().splitlines())
    return target, passed, reason, time.time() - start, log


def build(target, log_dir):
    log = os.path.join(log_dir, target + ".log")
    start = time.time()
    with open(log, "w") as out:
        rc = subprocess.call(["make", "--no-print-directory", target], stdout=out,
                             stderr=subprocess.STDOUT)
    return rc == 0, "exit %d" % rc, time.time() - start, log


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("-j", type=int, default=os.cpu_count())
    parser.add_argument("--known")
    parser.add_argument("--log-dir", default="build/logs")
    parser.add_argument("--limit", type=int, default=1200, help="wall-clock seconds per target")
    parser.add_argument("--prebuild", help="make target built while the other targets run")
    parser.add_argument("--after", nargs="*", default=[],
                        help="targets that start only once the prebuild has been made")
    parser.add_argument("targets", nargs="*")
    args = parser.parse_args()
    if not args.targets and not args.after:
        print("FAIL: no test targets")
        print("tests: 0 passed, 1 failed")
        return 1
    os.makedirs(args.log_dir, exist_ok=True)
    known = read_known(args.known)
    results = []

    def after(target):
        if prebuilt is not None:
            made, reason, _, _ = prebuilt.result()
            if not made:
                return target, False, "%s: %s" % (args.prebuild, reason), 0.0, None
        return run(target, args.log_dir, args.limit)

    # the prebuild is queued first, so a waiting --after target never holds its worker
    with concurrent.futures.ThreadPoolExecutor(max_workers=max(1, args.j)) as pool:
        prebuilt = pool.submit(build, args.prebuild, args.log_dir) if args.prebuild else None
        futures = [pool.submit(run, t, args.log_dir, args.limit) for t in args.targets]
        futures += [pool.submit(after, t) for t in args.after]
        if prebuilt is not None:
            made, reason, secs, log = prebuilt.result()
            print("%s: %s (%.0f s)%s" % ("BUILT" if made else "FAIL", args.prebuild, secs,
                                          "" if made else " " + reason), flush=True)
            if not made:
                results.append((args.prebuild, False, reason))
                sys.stdout.write("".join(open(log, errors="replace").readlines()[-20:]))
        for future in concurrent.futures.as_completed(futures):
            target, passed, reason, secs, log = future.result()
            results.append((target, passed, reason))
            tag = "PASS" if passed else ("KNOWN" if target in known else "FAIL")
            print("%s: %s (%.0f s)%s" % (tag, target, secs, "" if passed else " " + reason),
                  flush=True)
            if not passed and log:
                sys.stdout.write("".join(open(log, errors="replace").readlines()[-20:]))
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
