#!/usr/bin/env python3
"""Cover-point report of the top-level tests, read from Verilator coverage data files.

Reads one or more coverage.dat files (as written by the simulator with --coverage-user, or
merged by verilator_coverage --write), keeps the covergroup bins of the environment
(dv/tb/vtm_coverage.svh, page v_covergroup/...), adds up the counts of equal bins over the files
and prints, per coverpoint and cross, the bins hit and the bins never hit. It then lists each
line of the test plan's table (doc/testplan.rst) with the coverpoints of the environment that
measure part of it, or says that the environment has none for it. Nothing is estimated: a bin
counts as hit only when its count in the data files is at least 1.

Exit status: 0 when at least one data file was read and it held covergroup bins; 1 otherwise
(no data, no covergroup bins: the report cannot be made). --min-pct P also fails when a
coverpoint named with --require is below P percent of its bins.
"""
import argparse
import collections
import os
import re
import sys

# Test plan features and the coverpoints (covergroup.coverpoint) of vtm_coverage that measure a
# part of them. A feature with no entry has no cover point in the top-level environment.
PLAN = [
    ("Register map: offsets, reset values, access types, W1C, PSLVERR", []),
    ("APB clock-domain crossing", []),
    ("Ring set-up, doorbell, index wrap, ring full", ["cg_ring.cp_ring"]),
    ("Descriptor validation (nine rules)", ["cg_bad.cp_rule"]),
    ("Ring state machine", ["cg_ring.cp_state", "cg_ring.x_ring_state"]),
    ("Weighted round-robin between rings", []),
    ("Read DMA: alignment, 4 KB, errors",
     ["cg_align.cp_h_off", "cg_align.cp_y_off", "cg_align.x_off", "cg_align.cp_cross4k",
      "cg_align.cp_h_mode", "cg_align.cp_y_mode"]),
    ("Tile buffer input schedule (every NR x NT)", ["cg_size.cp_ntnr", "cg_size.cp_g"]),
    ("QR decomposition (every NR x NT)", ["cg_size.cp_ntnr"]),
    ("Rotation replay: groups of more than one tile, G up to 4096", ["cg_size.cp_g"]),
    ("Distributor: sequence numbers, reorder slots, lane credits", []),
    ("Detection lane (NT x constellation x K)",
     ["cg_size.cp_nt", "cg_size.cp_mod", "cg_size.cp_k", "cg_size.x_size",
      "cg_size.x_ntnr_mod"]),
    ("Output reorder and write DMA: packing, WSTRB, 4 KB",
     ["cg_align.cp_llr_off", "cg_size.cp_count"]),
    ("LLR format and sign", []),
    ("Completion, interrupts", ["cg_irq.cp_irq", "cg_irq.cp_en", "cg_irq.x_irq",
                                "cg_status.cp_status"]),
    ("Drain and abort", ["cg_ring.cp_state"]),
    ("Errors: descriptor, H and y read, LLR write, status write",
     ["cg_err.cp_kind", "cg_err.cp_resp", "cg_err.x_err", "cg_status.cp_status"]),
    ("Reset under traffic and random initial state", []),
    ("Performance targets", []),
]


def parse_dat(path):
    """Yield (keys, count) for every coverage point of a Verilator coverage data file."""
    with open(path, encoding="latin-1") as f:
        for line in f:
            if not line.startswith("C '"):
                continue
            end = line.rfind("'")
            body = line[3:end]
            count = int(line[end + 1:].strip())
            keys = {}
            for field in body.split("\x01"):
                if not field:
                    continue
                k, _, v = field.partition("\x02")
                keys[k] = v
            yield keys, count


def bin_id(keys):
    """(covergroup, coverpoint, bin) of a covergroup bin, or None for other coverage."""
    page = keys.get("page", "")
    if not page.startswith("v_covergroup/"):
        return None
    hier = keys.get("h") or keys.get("hier") or ""
    binname = keys.get("bin")
    # hier ends in "<coverpoint>.<bin>"; the covergroup is the page's last part.
    cg = page.split("/", 1)[1]
    cg = re.sub(r"^__vlAnonCG_", "", cg)
    if binname and hier.endswith("." + binname):
        cp = hier[:-len(binname) - 1].split(".")[-1]
    else:
        parts = hier.split(".")
        cp = parts[-2] if len(parts) >= 2 else "?"
        binname = binname or parts[-1]
    cp = re.sub(r"^__Vcp_", "", cp)
    kind = keys.get("bin_type", "normal")
    return cg, cp, binname, kind


def main():
    ap = argparse.ArgumentParser()
    ap.add_argument("--require", action="append", default=[],
                    help="covergroup.coverpoint that must reach --min-pct")
    ap.add_argument("--min-pct", type=float, default=0.0)
    ap.add_argument("files", nargs="*")
    args = ap.parse_args()
    files = [f for f in args.files if os.path.isfile(f)]
    if not files:
        print("coverage: no coverage data file found (run the tests first)")
        print("COVERAGE REPORT FAILED")
        return 1
    counts = collections.OrderedDict()
    for path in files:
        for keys, count in parse_dat(path):
            bid = bin_id(keys)
            if bid is None:
                continue
            counts[bid] = counts.get(bid, 0) + count
    if not counts:
        print("coverage: %d data files, but no covergroup bins in them" % len(files))
        print("COVERAGE REPORT FAILED")
        return 1
    points = collections.OrderedDict()
    for (cg, cp, b, kind), c in counts.items():
        if kind != "normal":
            continue
        points.setdefault((cg, cp), []).append((b, c))
    print("coverage: %d data files" % len(files))
    summary = {}
    for (cg, cp), bins in points.items():
        hit = [b for b, c in bins if c > 0]
        miss = [b for b, c in bins if c == 0]
        pct = 100.0 * len(hit) / len(bins)
        summary["%s.%s" % (cg, cp)] = (len(hit), len(bins), pct)
        print("%-22s %-14s %5d of %5d bins hit (%5.1f %%)" % (cg, cp, len(hit), len(bins), pct))
        if miss:
            shown = ", ".join(miss[:12]) + (" ... (%d more)" % (len(miss) - 12)
                                            if len(miss) > 12 else "")
            print("    never hit: %s" % shown)
    print()
    print("Test plan features and the cover points of the top-level environment:")
    for feat, cps in PLAN:
        if not cps:
            print("  %-62s no cover point in the top-level environment" % feat)
            continue
        parts = []
        for cp in cps:
            if cp in summary:
                h, n, _ = summary[cp]
                parts.append("%s %d/%d" % (cp, h, n))
            else:
                parts.append("%s missing from the data" % cp)
        print("  %-62s %s" % (feat, "; ".join(parts)))
    rc = 0
    for cp in args.require:
        if cp not in summary:
            print("coverage: required coverpoint %s missing from the data" % cp)
            rc = 1
        elif summary[cp][2] < args.min_pct:
            print("coverage: %s at %.1f %%, below %.1f %%" % (cp, summary[cp][2], args.min_pct))
            rc = 1
    print("COVERAGE REPORT " + ("FAILED" if rc else "DONE"))
    return rc


if __name__ == "__main__":
    sys.exit(main())
