#!/usr/bin/env python3
"""Run each named test as `make run-<name>`, in parallel, and print one summary line.

A test passes only when its make target exits 0 and its log holds the line "TEST PASSED" and
no line "TEST FAILED". A test listed in the known-failures file that fails is reported as a
known failure and does not fail the suite; any other failure does. A test that runs past its
time limit (--timeout, default one hour, which includes waiting for a simulator build that
several tests share) fails.
"""
import argparse
import concurrent.futures
import os
import subprocess
import sys
import time


def load_known(path):
    known = {}
    if not os.path.exists(path):
        return known
    with open(path, encoding="utf-8") as f:
        for line in f:
            line = line.strip()
            if not line or line.startswith("#"):
                continue
            name, _, reason = line.partition(" ")
            known[name] = reason.strip()
    return known


def run_one(name, build, timeout):
    log_dir = os.path.join(build, "logs")
    os.makedirs(log_dir, exist_ok=True)
    log_path = os.path.join(log_dir, name + ".log")
    start = time.time()
    with open(log_path, "w", encoding="utf-8") as log:
        try:
            rc = subprocess.run(["make", "--no-print-directory", "run-" + name],
                                stdout=log, stderr=subprocess.STDOUT,
                                timeout=timeout).returncode
        except subprocess.TimeoutExpired:
            rc = "timeout"
    with open(log_path, encoding="utf-8", errors="replace") as log:
        text = log.read()
    passed = (rc == 0 and "TEST PASSED" in text and "TEST FAILED" not in text)
    return name, passed, rc, time.time() - start, log_path


def main():
    ap = argparse.ArgumentParser()
    ap.add_argument("--jobs", type=int, default=4)
    ap.add_argument("--build", default="build")
    ap.add_argument("--known", default="dv/known_failures.txt")
    ap.add_argument("--timeout", type=int, default=3600)
    ap.add_argument("--first", default="",
                    help="tests (of those named) to start first, in this order")
    ap.add_argument("tests", nargs="+")
    args = ap.parse_args()
    known = load_known(args.known)
    results = []
    # The pool starts the tests in the order submitted: the --first ones, then the others in
    # the order named. Each test named runs once.
    named = list(dict.fromkeys(args.tests))
    first = [t for t in dict.fromkeys(args.first.split()) if t in named]
    order = first + [t for t in named if t not in first]
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        futs = [pool.submit(run_one, t, args.build, args.timeout) for t in order]
        for fut in concurrent.futures.as_completed(futs):
            name, passed, rc, secs, log = fut.result()
            if passed:
                tag = "PASS" if name not in known else "PASS (listed as a known issue)"
            elif name in known:
                tag = "KNOWN-FAIL (%s)" % known[name]
            else:
                tag = "FAIL rc=%s log=%s" % (rc, log)
            print("%-40s %-6.1fs %s" % (name, secs, tag), flush=True)
            results.append((name, passed))
    n_pass = sum(1 for _, p in results if p)
    n_known = sum(1 for n, p in results if not p and n in known)
    n_fail = sum(1 for n, p in results if not p and n not in known)
    if n_known:
        print("known issues: %d listed test(s) failed, see dv/known_failures.txt" % n_known)
    print("unexpected failures: %d" % n_fail)
    print("%d passed, %d failed" % (n_pass, n_fail + n_known))
    return 1 if n_fail else 0


if __name__ == "__main__":
    sys.exit(main())
