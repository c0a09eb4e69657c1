#!/usr/bin/env python3
"""Code-coverage report of the design (make coverage, dv/mk/coverage.mk).

Reads Verilator coverage data files (the unit tests' and the top-level tests' runs), keeps the
line and branch points of the design's files (rtl/), sums each point over all tests and all
instances of its module, removes the points of the exclusions file, and reports per unit (the
folder under rtl/) and per file:
  lines     a source line that carries a line or branch point; hit when a point on it counted
  branches  each arm of an if or case (Verilator's v_branch points); hit when it counted
Writes <out>/coverage.rst (the per-unit table), <out>/files.txt (per file) and
<out>/missed/<unit>.txt (every line and branch not hit, with the point's kind). Exit status 1
when a data file can't be parsed, when no design point was read, when an exclusion names no
point, or (with --target) when a unit is below the target; the table is written either way.
"""
import argparse
import collections
import glob
import os
import re
import sys

POINT_RE = re.compile(r"^C '(.*)' (\d+)$")


def parse_ranges(text):
    """Line set of a point, e.g. '3-4,7' -> {3, 4, 7}."""
    lines = set()
    for part in text.split(","):
        if not part:
            continue
        if "-" in part:
            a, b = part.split("-", 1)
            lines.update(range(int(a), int(b) + 1))
        else:
            lines.add(int(part))
    return lines


def rtl_path(path):
    """The design-relative path (rtl/...) of a data file's source name, or None."""
    norm = path.replace("\\", "/")
    idx = norm.rfind("/rtl/")
    if norm.startswith("rtl/"):
        return norm
    if idx >= 0:
        return norm[idx + 1:]
    return None


def read_points(files):
    """Sum of each design point over the files: key (file, line, col, kind, comment)."""
    points = collections.defaultdict(int)
    lines_of = {}
    for name in files:
        with open(name, encoding="utf-8", errors="strict") as f:
            first = f.readline()
            if not first.startswith("# SystemC::Coverage"):
                raise ValueError(f"{name}: not a coverage data file")
            for num, raw in enumerate(f, start=2):
                raw = raw.rstrip("\n")
                if not raw:
                    continue
                m = POINT_RE.match(raw)
                if not m:
                    raise ValueError(f"{name}:{num}: unparsed line")
                fields = {}
                for kv in m.group(1).split("\x01"):
                    if not kv:
                        continue
                    k, _, v = kv.partition("\x02")
                    fields[k] = v
                page = fields.get("page", "")
                if page.startswith("v_line/"):
                    kind = "line"
                elif page.startswith("v_branch/"):
                    kind = "branch"
                else:
                    continue  # user cover points and toggle points are not code coverage
                src = rtl_path(fields.get("f", ""))
                if src is None:
                    continue
                key = (src, int(fields.get("l", "0")), int(fields.get("n", "0")), kind,
                       fields.get("o", ""))
                points[key] += int(m.group(2))
                lines_of[key] = parse_ranges(fields.get("S", fields.get("l", "0")))
    return points, lines_of


def read_exclusions(path):
    """Rows: file, first line, last line, kind (line, branch or all), reason."""
    rows = []
    with open(path, encoding="utf-8") as f:
        for num, raw in enumerate(f, start=1):
            raw = raw.rstrip("\n")
            if not raw.strip() or raw.startswith("#"):
                continue
            cols = raw.split("\t")
            if len(cols) != 5 or cols[3] not in ("line", "branch", "all") or not cols[4].strip():
                raise ValueError(f"{path}:{num}: want file, first, last, kind, reason (tabs)")
            rows.append((cols[0], int(cols[1]), int(cols[2]), cols[3], cols[4], num))
    return rows


def unit_of(src):
    parts = src.split("/")
    return parts[1] if len(parts) > 2 else "rtl"


def main():
    ap = argparse.ArgumentParser()
    ap.add_argument("--data", nargs="+", required=True, help="data files or globs")
    ap.add_argument("--exclude", required=True)
    ap.add_argument("--out", required=True)
    ap.add_argument("--target", type=float, default=None, help="percent, lines and branches")
    args = ap.parse_args()

    files = sorted({f for pat in args.data for f in glob.glob(pat)})
    if not files:
        print("coverage: no data files found", file=sys.stderr)
        return 1
    try:
        points, lines_of = read_points(files)
        excl = read_exclusions(args.exclude)
    except (ValueError, OSError, UnicodeDecodeError) as err:
        print(f"coverage: {err}", file=sys.stderr)
        return 1
    if not points:
        print("coverage: no line or branch point of rtl/ in the data", file=sys.stderr)
        return 1

    rc = 0
    excluded = set()
    for src, lo, hi, kind, reason, num in excl:
        hit = [k for k in points if k[0] == src and lo <= k[1] <= hi
               and (kind == "all" or k[3] == kind)]
        if not hit:
            print(f"coverage: exclusion on line {num} ({src}:{lo}-{hi}) names no point")
            rc = 1
        excluded.update(hit)

    # Per file: lines (hit when any point on the line counted) and branches.
    line_hit = collections.defaultdict(dict)   # file -> line -> bool
    line_excl = collections.defaultdict(set)
    br = collections.defaultdict(lambda: [0, 0])
    missed = collections.defaultdict(list)
    for key, count in points.items():
        src, line, col, kind, comment = key
        if key in excluded:
            line_excl[src].update(lines_of[key])
            continue
        for ln in lines_of[key]:
            line_hit[src][ln] = line_hit[src].get(ln, False) or count > 0
        if kind == "branch":
            br[src][1] += 1
            if count > 0:
                br[src][0] += 1
            else:
                missed[unit_of(src)].append(f"{src}:{line}:{col} branch {comment}")
    for src, lines in line_hit.items():
        for ln, hit in sorted(lines.items()):
            if not hit:
                missed[unit_of(src)].append(f"{src}:{ln} line")

    units = collections.defaultdict(lambda: [0, 0, 0, 0])
    file_rows = []
    for src in sorted(set(line_hit) | set(br)):
        lh = sum(1 for v in line_hit[src].values() if v)
        lt = len(line_hit[src])
        bh, bt = br[src]
        u = units[unit_of(src)]
        u[0] += lh
        u[1] += lt
        u[2] += bh
        u[3] += bt
        file_rows.append((src, lh, lt, bh, bt))

    def pct(h, t):
        return 100.0 * h / t if t else 100.0

    os.makedirs(os.path.join(args.out, "missed"), exist_ok=True)
    with open(os.path.join(args.out, "files.txt"), "w", encoding="utf-8") as f:
        for src, lh, lt, bh, bt in file_rows:
            f.write(f"{src}\tlines {lh}/{lt} {pct(lh, lt):.1f} %\t"
                    f"branches {bh}/{bt} {pct(bh, bt):.1f} %\n")
    for unit, rows in missed.items():
        with open(os.path.join(args.out, "missed", unit + ".txt"), "w", encoding="utf-8") as f:
            f.write("\n".join(sorted(rows)) + "\n")

    hdr = ("unit", "lines hit", "lines", "line %", "branches hit", "branches", "branch %")
    table = []
    for unit in sorted(units):
        lh, lt, bh, bt = units[unit]
        table.append((unit, str(lh), str(lt), f"{pct(lh, lt):.1f}", str(bh), str(bt),
                      f"{pct(bh, bt):.1f}"))
        if args.target is not None and (pct(lh, lt) < args.target or pct(bh, bt) < args.target):
            rc = 1
    widths = [max(len(r[i]) for r in table + [hdr]) for i in range(len(hdr))]
    sep = "  ".join("=" * w for w in widths)
    with open(os.path.join(args.out, "coverage.rst"), "w", encoding="utf-8") as f:
        f.write(sep + "\n" + "  ".join(h.ljust(w) for h, w in zip(hdr, widths)) + "\n" + sep + "\n")
        for r in table:
            f.write("  ".join(c.ljust(w) for c, w in zip(r, widths)) + "\n")
        f.write(sep + "\n")
    print(open(os.path.join(args.out, "coverage.rst"), encoding="utf-8").read(), end="")
    print(f"coverage: {len(files)} data files, {len(points)} design points, "
          f"{len(excluded)} excluded")
    if args.target is not None:
        below = [r[0] for r in table if float(r[3]) < args.target or float(r[6]) < args.target]
        print(f"coverage: units below {args.target:.0f} % of lines or branches: "
              f"{', '.join(below) if below else 'none'}")
    return rc


if __name__ == "__main__":
    sys.exit(main())
