#!/usr/bin/env python3
"""Mutation run: one-line faults of the RTL, each applied to a copy of the design and run
against the tests that the fault table names (dv/mutants/vtm_mutants.tsv).

The faults are deliberate test bugs. Each is applied to a copy of the committed tree under the
build folder, never to the product. A fault is killed when one of its tests fails in simulation
(a failed check, an assertion, the testbench's cycle watchdog); a build error or a wall-clock
time-out is no kill and is reported as such.

  vtm_mutants.py draw --table T --count N --seed S     ids of N faults drawn with shuf
  vtm_mutants.py run --table T --ids ... --out DIR     apply, run, report killed / survived
  vtm_mutants.py check --table T                       every fault applies to the tree

The top-level simulators a fault's tests build in its copy are large builds: --large-wrap gives
the command that runs each under the machine's lock of large builds (the copy's make gets it as
DV_TOP_BUILD_WRAP), --lane-wrap the one for the lane testbench builds (TB_LANE_BUILD_WRAP);
dv/mk/mutants.mk passes the settings of dv/mk/coverage.mk. An empty command takes no lock.
"""
import argparse
import concurrent.futures
import os
import subprocess
import sys
import time

COLUMNS = ["id", "unit", "class", "file", "old", "new", "tests", "note"]


def load_table(path):
    rows = []
    with open(path, encoding="utf-8") as f:
        for num, line in enumerate(f, 1):
            if not line.strip() or line.startswith("#"):
                continue
            cols = line.rstrip("\n").split("\t")
            if len(cols) != len(COLUMNS):
                sys.exit(f"{path}:{num}: {len(cols)} columns, {len(COLUMNS)} expected")
            row = dict(zip(COLUMNS, cols))
            for key in ("old", "new"):
                row[key] = row[key].replace("\\t", "\t")
            rows.append(row)
    ids = [r["id"] for r in rows]
    if len(set(ids)) != len(ids):
        sys.exit(f"{path}: repeated fault id")
    return rows


def draw(args):
    rows = load_table(args.table)
    # shuf's random source: a fixed byte stream made from the seed, so the draw is repeatable.
    source = os.path.join(args.out, "shuf-source.bin")
    os.makedirs(args.out, exist_ok=True)
    with open(source, "wb") as f:
        f.write((str(args.seed) + "\n").encode() * 65536)
    ids = "\n".join(r["id"] for r in rows) + "\n"
    res = subprocess.run(["shuf", "-n", str(args.count), "--random-source=" + source],
                         input=ids, capture_output=True, text=True, check=True)
    drawn = res.stdout.split()
    if len(drawn) != args.count:
        sys.exit(f"draw: the table has {len(rows)} faults, {args.count} asked")
    print(" ".join(drawn))


def apply_fault(row, src):
    path = os.path.join(src, row["file"])
    with open(path, encoding="utf-8") as f:
        lines = f.read().split("\n")
    hits = [i for i, l in enumerate(lines) if row["old"] in l]
    if len(hits) != 1:
        return None, f"old text found on {len(hits)} lines of {row['file']}"
    i = hits[0]
    if lines[i].count(row["old"]) != 1:
        return None, f"old text found twice on line {i + 1} of {row['file']}"
    lines[i] = lines[i].replace(row["old"], row["new"])
    with open(path, "w", encoding="utf-8") as f:
        f.write("\n".join(lines))
    return i + 1, ""


def classify(text, rc):
    """passed, failed (a check of the running simulation), build-error or timeout."""
    if rc == "timeout":
        return "timeout"
    if ("TEST FAILED (build)" in text or "Exiting due to" in text or "No rule to make" in text or
            ("build of " in text and " failed" in text)):
        return "build-error"
    if rc == 0 and "TEST PASSED" in text and "TEST FAILED" not in text:
        return "passed"
    return "failed"


def check(args):
    bad = 0
    for row in load_table(args.table):
        with open(row["file"], encoding="utf-8") as f:
            lines = f.read().split("\n")
        hits = [i + 1 for i, l in enumerate(lines) if l.count(row["old"]) == 1]
        others = [i + 1 for i, l in enumerate(lines) if row["old"] in l]
        if len(hits) != 1 or len(others) != 1:
            print(f"{row['id']}: old text on lines {others} of {row['file']}")
            bad += 1
        else:
            print(f"{row['id']}: {row['file']}:{hits[0]} {row['class']}")
    print(f"mutants-check: {bad} of the table's faults do not apply")
    return 1 if bad else 0


def run_one(row, root, out, timeout, wraps):
    work = os.path.join(out, row["id"])
    src = os.path.join(work, "src")
    subprocess.run(["rm", "-rf", work], check=True)
    os.makedirs(src)
    files = subprocess.run(["git", "-C", root, "ls-files", "-z"], capture_output=True,
                           check=True).stdout
    subprocess.run(["tar", "-C", root, "--null", "-T", "-", "-cf", os.path.join(work, "t.tar")],
                   input=files, check=True)
    subprocess.run(["tar", "-C", src, "-xf", os.path.join(work, "t.tar")], check=True)
    os.remove(os.path.join(work, "t.tar"))
    line, err = apply_fault(row, src)
    if line is None:
        return row, "not-applied", 0, err
    result = "survived"
    detail = []
    for test in row["tests"].split():
        log_path = os.path.join(work, test + ".log")
        start = time.time()
        with open(log_path, "w", encoding="utf-8") as log:
            try:
                rc = subprocess.run(["make", "--no-print-directory", "-C", src, "BUILD=build",
                                     "JOBS=2"] + wraps + ["run-" + test], stdout=log,
                                    stderr=subprocess.STDOUT, timeout=timeout).returncode
            except subprocess.TimeoutExpired:
                rc = "timeout"
        with open(log_path, encoding="utf-8", errors="replace") as log:
            state = classify(log.read(), rc)
        detail.append(f"{test}: {state} ({time.time() - start:.0f} s)")
        if state == "failed":
            result = "killed"
            break
        if state in ("build-error", "timeout"):
            result = state
            break
    subprocess.run(["rm", "-rf", os.path.join(src, "build")], check=False)
    return row, result, line, "; ".join(detail)


def run(args):
    rows = {r["id"]: r for r in load_table(args.table)}
    missing = [i for i in args.ids if i not in rows]
    if missing:
        sys.exit("run: no fault " + " ".join(missing))
    os.makedirs(args.out, exist_ok=True)
    report = os.path.join(args.out, "report.tsv")
    results = []
    # The copy's make runs its large and lane builds under these commands (its own defaults
    # take no lock outside make coverage).
    wraps = ["DV_TOP_BUILD_WRAP=" + args.large_wrap, "TB_LANE_BUILD_WRAP=" + args.lane_wrap]
    print(f"mutants: top-level builds under '{args.large_wrap}', lane builds under "
          f"'{args.lane_wrap}'", flush=True)
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        futs = [pool.submit(run_one, rows[i], args.root, args.out, args.timeout, wraps)
                for i in args.ids]
        for fut in concurrent.futures.as_completed(futs):
            row, result, line, detail = fut.result()
            results.append((row, result, line, detail))
            print(f"{row['id']} {row['file']}:{line} {row['class']}: {result} ({detail})",
                  flush=True)
    order = {i: n for n, i in enumerate(args.ids)}
    results.sort(key=lambda r: order[r[0]["id"]])
    with open(report, "w", encoding="utf-8") as f:
        f.write("id\tunit\tclass\tfile\tline\tresult\tdetail\n")
        for row, result, line, detail in results:
            f.write(f"{row['id']}\t{row['unit']}\t{row['class']}\t{row['file']}\t{line}\t"
                    f"{result}\t{detail}\n")
    counts = {}
    for _, result, _, _ in results:
        counts[result] = counts.get(result, 0) + 1
    print("mutants: " + ", ".join(f"{n} {k}" for k, n in sorted(counts.items())) +
          f"; report {report}")
    # A survivor, a fault that did not apply or build, and a time-out all fail the target.
    return 0 if counts.get("killed", 0) == len(results) else 1


def main():
    ap = argparse.ArgumentParser()
    sub = ap.add_subparsers(dest="cmd", required=True)
    d = sub.add_parser("draw")
    d.add_argument("--table", required=True)
    d.add_argument("--count", type=int, default=30)
    d.add_argument("--seed", type=int, required=True)
    d.add_argument("--out", required=True)
    r = sub.add_parser("run")
    r.add_argument("--table", required=True)
    r.add_argument("--root", default=".")
    r.add_argument("--out", required=True)
    r.add_argument("--jobs", type=int, default=4)
    r.add_argument("--timeout", type=int, default=3600)
    r.add_argument("--ids", nargs="+", required=True)
    r.add_argument("--large-wrap", required=True,
                   help="command that runs a top-level build under the large-build lock")
    r.add_argument("--lane-wrap", required=True,
                   help="command that runs a lane testbench build under the lane-build lock")
    c = sub.add_parser("check")
    c.add_argument("--table", required=True)
    args = ap.parse_args()
    if args.cmd == "check":
        return check(args)
    if args.cmd == "draw":
        draw(args)
        return 0
    return run(args)


if __name__ == "__main__":
    sys.exit(main())
