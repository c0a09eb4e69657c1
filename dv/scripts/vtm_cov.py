#!/usr/bin/env python3
"""Code-coverage report of the design (make coverage, dv/mk/coverage.mk).

Reads Verilator coverage data files (the unit tests' and the top-level tests' runs), keeps the
line and branch points of the design's files (rtl/), sums each point over all tests and all
instances of its module, removes the points of the exclusions file, and reports per unit (the
folder under rtl/) and per file:
  lines     a source line that carries a point (a block's or an arm's); hit when a point on
            it counted
  branches  each arm of an if (if, else if, else; also the implicit else of an if without
            one), each item of a case and each arm of a conditional operator: the points
            Verilator names if, elsif, else, case, cond_then and cond_else, under v_branch or
            v_line alike; hit when it counted
Writes <out>/coverage.rst (the per-unit table), <out>/files.txt (per file) and
<out>/missed/<unit>.txt (every line and branch not hit, with the point's kind) and
<out>/exclusions.txt (each exclusion with the points it removed). With --rtl, the design's files
are those of its file lists (--filelist, default rtl/vtm.f and the lists it names): a file
there with a procedural block (always, initial) that carries no point in the data, a file of
functions or tasks only that no build read (--compiled, the builds' __verFiles.dat) and a unit
of such files are reported as "no data" and fail the report (a unit that no test compiled is
never a pass). Exit status 1 when a data file can't be parsed,
when no design point was read, when an exclusion names no point or names a point that counted
(the code is reached after all), when a design file or unit has no data, or (with --target)
when a unit is below the target; the table is written either way.
"""
import argparse
import collections
import glob
import os
import re
import sys

POINT_RE = re.compile(r"^C '(.*)' (\d+)$")
BRANCH_NAMES = ("if", "else", "elsif", "case", "cond_then", "cond_else")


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
                if not (page.startswith("v_line/") or page.startswith("v_branch/")):
                    continue  # user cover points and toggle points are not code coverage
                # An arm of an if, case or conditional operator is a branch, whichever page
                # Verilator files it under (it puts case items, the first arm of an if .. else
                # if chain and some nested arms under v_line); a block is a line.
                kind = "branch" if fields.get("o", "") in BRANCH_NAMES else "line"
                src = rtl_path(fields.get("f", ""))
                if src is None:
                    continue
                key = (src, int(fields.get("l", "0")), int(fields.get("n", "0")), kind,
                       fields.get("o", ""))
                points[key] += int(m.group(2))
                lines_of[key] = parse_ranges(fields.get("S", fields.get("l", "0")))
    return points, lines_of


def read_exclusions(path):
    """Rows: file, first line, last line, kind (line, branch or all; branch:<name> for the
    branch points of that name only, e.g. branch:cond_else), reason."""
    rows = []
    with open(path, encoding="utf-8") as f:
        for num, raw in enumerate(f, start=1):
            raw = raw.rstrip("\n")
            if not raw.strip() or raw.startswith("#"):
                continue
            cols = raw.split("\t")
            kind, _, name = cols[3].partition(":") if len(cols) == 5 else ("", "", "")
            if len(cols) != 5 or kind not in ("line", "branch", "all") or not cols[4].strip() \
                    or (name and kind != "branch"):
                raise ValueError(f"{path}:{num}: want file, first, last, kind, reason (tabs)")
            rows.append((cols[0], int(cols[1]), int(cols[2]), cols[3], cols[4], num))
    return rows


PROC_RE = re.compile(r"\b(always|always_ff|always_comb|always_latch|initial)\b")
FUNC_RE = re.compile(r"\b(function|task)\b")
VERFILE_RE = re.compile(r'^S\s.*"([^"]+)"\s*$')


def strip_comments(text):
    text = re.sub(r"/\*.*?\*/", " ", text, flags=re.S)
    return re.sub(r"//[^\n]*", "", text)


def design_files(filelist, root):
    """The .sv files of a file list and of the lists it names (-f), relative to root."""
    out = []
    with open(os.path.join(root, filelist), encoding="utf-8") as f:
        for raw in f:
            words = raw.split()
            if not words or words[0].startswith("//") or words[0].startswith("+"):
                continue
            if words[0] == "-f":
                out += design_files(words[1], root)
            elif words[0].endswith(".sv") or words[0].endswith(".v"):
                out.append(os.path.normpath(words[0]))
    return out


def code_kind(path):
    """'proc' for a file with a procedural block (Verilator gives each a line point), 'func'
    for one with functions or tasks only (Verilator gives some none), else None."""
    with open(path, encoding="utf-8") as f:
        text = strip_comments(f.read())
    if PROC_RE.search(text):
        return "proc"
    return "func" if FUNC_RE.search(text) else None


def compiled_files(patterns):
    """Design files that Verilator read in the builds whose __verFiles.dat match."""
    out = set()
    for name in sorted({f for pat in patterns for f in glob.glob(pat, recursive=True)}):
        with open(name, encoding="utf-8") as f:
            for raw in f:
                m = VERFILE_RE.match(raw.rstrip("\n"))
                if m and rtl_path(m.group(1)) is not None:
                    out.add(os.path.normpath(rtl_path(m.group(1))))
    return out


SOURCES = {}


def ends_in_return(root, src, lines):
    """Whether the last source line of an arm is a return statement (Verilator 5.052 drops the
    count of an arm of a function that ends in return)."""
    if src not in SOURCES:
        try:
            with open(os.path.join(root, src), encoding="utf-8") as f:
                SOURCES[src] = f.read().split("\n")
        except OSError:
            SOURCES[src] = []
    text = SOURCES[src]
    last = max(lines) if lines else 0
    return 0 < last <= len(text) and text[last - 1].strip().startswith("return")


def unit_of(src):
    parts = src.split("/")
    return parts[1] if len(parts) > 2 else "rtl"


def main(argv=None):
    ap = argparse.ArgumentParser()
    ap.add_argument("--data", nargs="+", required=True, help="data files or globs")
    ap.add_argument("--exclude", required=True)
    ap.add_argument("--out", required=True)
    ap.add_argument("--target", type=float, default=None, help="percent, lines and branches")
    ap.add_argument("--rtl", default=None,
                    help="tree root: check that each design file with code has data")
    ap.add_argument("--filelist", default="rtl/vtm.f")
    ap.add_argument("--compiled", nargs="*", default=[],
                    help="the builds' __verFiles.dat (globs): which files were compiled")
    args = ap.parse_args(argv)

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
    expected = []
    func_only = []
    compiled = set()
    if args.rtl is not None:
        try:
            kinds = {f: code_kind(os.path.join(args.rtl, f))
                     for f in dict.fromkeys(design_files(args.filelist, args.rtl))}
            compiled = compiled_files(args.compiled)
        except (OSError, UnicodeDecodeError) as err:
            print(f"coverage: {err}", file=sys.stderr)
            return 1
        expected = [f for f, k in kinds.items() if k is not None]
        func_only = [f for f, k in kinds.items() if k == "func"]
    excluded = set()
    excl_rows = []
    for src, lo, hi, kind, reason, num in excl:
        kname, _, pname = kind.partition(":")
        hit = [k for k in points if k[0] == src and lo <= k[1] <= hi
               and (kname == "all" or k[3] == kname) and (not pname or k[4] == pname)]
        if not hit:
            print(f"coverage: exclusion on line {num} ({src}:{lo}-{hi}) names no point")
            rc = 1
        counted = [k for k in hit if points[k] > 0]
        if counted:
            print(f"coverage: exclusion on line {num} ({src}:{lo}-{hi}) names "
                  f"{len(counted)} point(s) that counted, e.g. {counted[0][0]}:{counted[0][1]}")
            rc = 1
        excluded.update(hit)
        excl_rows.append(f"{src}:{lo}-{hi} {kind} ({len(hit)} points): {reason}")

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
                note = ""
                if args.rtl is not None and ends_in_return(args.rtl, src, lines_of[key]):
                    note = " (the arm ends in a return: Verilator does not count such an arm)"
                missed[unit_of(src)].append(f"{src}:{line}:{col} branch {comment}{note}")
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

    seen_files = {k[0] for k in points}
    # A file with a procedural block and no point: no test compiled and ran it. A file of
    # functions only may carry no point when compiled (Verilator gives some functions none):
    # no data only when no build read it.
    no_data_files = [f for f in expected if f not in seen_files
                     and (f not in func_only or f not in compiled)]
    no_points = [f for f in func_only if f not in seen_files and f in compiled]
    # A unit with no point in the data and a file without data has no data.
    no_data_units = sorted({unit_of(f) for f in no_data_files}
                           - {unit_of(f) for f in seen_files})
    for src in no_points:
        print(f"coverage: {src} compiled, functions only, carries no point")
        if unit_of(src) not in no_data_units:
            units[unit_of(src)]  # listed, with no line or branch
        file_rows.append((src, 0, 0, 0, 0))
    file_rows.sort()
    for src in no_data_files:
        print(f"coverage: no data for {src} (no test compiled it)")
        rc = 1

    def pct(h, t):
        return 100.0 * h / t if t else 100.0

    os.makedirs(os.path.join(args.out, "missed"), exist_ok=True)
    for old in glob.glob(os.path.join(args.out, "missed", "*.txt")):
        os.remove(old)  # the lists of an earlier report
    with open(os.path.join(args.out, "files.txt"), "w", encoding="utf-8") as f:
        for src, lh, lt, bh, bt in file_rows:
            f.write(f"{src}\tlines {lh}/{lt} {pct(lh, lt):.1f} %\t"
                    f"branches {bh}/{bt} {pct(bh, bt):.1f} %\n")
    with open(os.path.join(args.out, "exclusions.txt"), "w", encoding="utf-8") as f:
        f.write("".join(r + "\n" for r in excl_rows))
    for src in no_data_files:
        missed[unit_of(src)].append(f"{src} no data")
    for unit, rows in missed.items():
        with open(os.path.join(args.out, "missed", unit + ".txt"), "w", encoding="utf-8") as f:
            f.write("\n".join(sorted(rows)) + "\n")

    hdr = ("unit", "lines hit", "lines", "line %", "branches hit", "branches", "branch %")
    table = []
    partial = {unit_of(f) for f in no_data_files}
    for unit in sorted(units):
        lh, lt, bh, bt = units[unit]
        table.append((unit + (" *" if unit in partial else ""), str(lh), str(lt), f"{pct(lh, lt):.1f}" if lt else "none",
                      str(bh), str(bt), f"{pct(bh, bt):.1f}" if bt else "none"))
        if args.target is not None and (pct(lh, lt) < args.target or pct(bh, bt) < args.target):
            rc = 1
    for unit in no_data_units:
        table.append((unit, "no data", "-", "-", "no data", "-", "-"))
        rc = 1
    table.sort()
    widths = [max(len(r[i]) for r in table + [hdr]) for i in range(len(hdr))]
    sep = "  ".join("=" * w for w in widths)
    with open(os.path.join(args.out, "coverage.rst"), "w", encoding="utf-8") as f:
        f.write(sep + "\n" + "  ".join(h.ljust(w) for h, w in zip(hdr, widths)) + "\n" + sep + "\n")
        for r in table:
            f.write("  ".join(c.ljust(w) for c, w in zip(r, widths)) + "\n")
        f.write(sep + "\n")
        if partial - set(no_data_units):
            f.write("\n\\* a file of the unit has no data (listed below): the figures are "
                    "those of its other files\n")
        low = [(src, lh, lt, bh, bt) for src, lh, lt, bh, bt in file_rows
               if args.target is not None and (pct(lh, lt) < args.target
                                               or pct(bh, bt) < args.target)]
        low += [(src, 0, -1, 0, -1) for src in no_data_files]
        if low:
            fhdr = ("file", "lines", "line %", "branches", "branch %")
            frows = []
            for src, lh, lt, bh, bt in sorted(low):
                if lt < 0:
                    frows.append((src, "no data", "-", "no data", "-"))
                else:
                    frows.append((src, f"{lh}/{lt}", f"{pct(lh, lt):.1f}", f"{bh}/{bt}",
                                  f"{pct(bh, bt):.1f}"))
            fw = [max(len(r[i]) for r in frows + [fhdr]) for i in range(len(fhdr))]
            fsep = "  ".join("=" * w for w in fw)
            f.write(f"\nFiles below {args.target:.0f} % of lines or branches:\n\n")
            f.write(fsep + "\n" + "  ".join(h.ljust(w) for h, w in zip(fhdr, fw)) + "\n"
                    + fsep + "\n")
            for r in frows:
                f.write("  ".join(c.ljust(w) for c, w in zip(r, fw)) + "\n")
            f.write(fsep + "\n")
    print(open(os.path.join(args.out, "coverage.rst"), encoding="utf-8").read(), end="")
    print(f"coverage: {len(files)} data files, {len(points)} design points, "
          f"{len(excluded)} excluded")
    if no_data_units:
        print(f"coverage: units with no data: {', '.join(no_data_units)}")
    if args.target is not None:
        below = [r[0] for r in table if r[3] == "-" or r[0].endswith(" *")
                 or (r[3] != "none" and float(r[3]) < args.target)
                 or (r[6] != "none" and float(r[6]) < args.target)]
        print(f"coverage: units below {args.target:.0f} % of lines or branches, or without "
              f"data in a file (*): "
              f"{', '.join(below) if below else 'none'}")
    return rc


def point(src, line, col, kind, comment, count, hier="tb.u"):
    """One data-file line of a Verilator point."""
    page = "v_branch/m" if kind == "branch" else "v_line/m"
    f = {"f": src, "l": str(line), "n": str(col), "t": kind, "page": page, "o": comment,
         "S": str(line), "h": hier}
    return "C '" + "".join(f"\x01{k}\x02{v}" for k, v in f.items()) + f"' {count}\n"


def selftest(root):
    """The report's own checks on a made-up two-unit tree: each case's exit status must be the
    one expected; each failing case has one reason to fail. Returns 0 when every case gives
    it."""
    os.makedirs(os.path.join(root, "rtl", "a"), exist_ok=True)
    os.makedirs(os.path.join(root, "rtl", "b"), exist_ok=True)
    with open(os.path.join(root, "rtl", "vtm.f"), "w", encoding="utf-8") as f:
        f.write("-f rtl/a/a.f\n-f rtl/b/b.f\n")
    os.makedirs(os.path.join(root, "rtl", "c"), exist_ok=True)
    with open(os.path.join(root, "rtl", "vtm.f"), "a", encoding="utf-8") as f:
        f.write("-f rtl/c/c.f\n")
    for u in ("a", "b", "c"):
        with open(os.path.join(root, "rtl", u, u + ".f"), "w", encoding="utf-8") as f:
            f.write(f"rtl/{u}/{u}.sv\n")
        with open(os.path.join(root, "rtl", u, u + ".sv"), "w", encoding="utf-8") as f:
            if u == "c":  # functions only: Verilator may give it no point
                f.write("package c;\n  function automatic int f(int x);\n    return x;\n"
                        "  endfunction\nendpackage\n")
            else:
                f.write("module m;\n  always_comb begin\n  end\nendmodule\n")
    ver_all = os.path.join(root, "all__verFiles.dat")
    ver_ab = os.path.join(root, "ab__verFiles.dat")
    for path, units in ((ver_all, "abc"), (ver_ab, "ab")):
        with open(path, "w", encoding="utf-8") as f:
            f.write("# DESCRIPTION: test\n" + "".join(
                f'S 1 2 3 4 5 6 "x" "rtl/{u}/{u}.sv"\n' for u in units))
    hdr = "# SystemC::Coverage-3\n"
    full_a = [point("rtl/a/a.sv", 2, 3, "line", "block", 5),
              point("rtl/a/a.sv", 3, 5, "branch", "if", 2),
              point("rtl/a/a.sv", 3, 6, "branch", "else", 3)]
    full_b = [point("rtl/b/b.sv", 2, 3, "line", "block", 5),
              point("rtl/b/b.sv", 4, 7, "line", "case", 1),
              point("rtl/b/b.sv", 5, 7, "line", "case", 0)]

    def data(name, rows):
        path = os.path.join(root, name)
        with open(path, "w", encoding="utf-8") as f:
            f.write(hdr + "".join(rows))
        return path

    def excl(name, rows):
        path = os.path.join(root, name)
        with open(path, "w", encoding="utf-8") as f:
            f.write("# test\n" + "".join("\t".join(r) + "\n" for r in rows))
        return path

    d_full = data("full.dat", full_a + full_b)
    d_no_b = data("no_b.dat", full_a)
    d_bad = data("bad.dat", full_a + ["C 'broken\n"])
    e_none = excl("none.tsv", [])
    e_case = excl("case.tsv", [("rtl/b/b.sv", "5", "5", "branch:case",
                                "default of a decoded FSM")])
    e_stale = excl("stale.tsv", [("rtl/b/b.sv", "5", "5", "branch", "default of a decoded FSM"),
                                 ("rtl/b/b.sv", "9", "9", "all", "gone")])
    e_hit = excl("hit.tsv", [("rtl/b/b.sv", "5", "5", "branch", "default of a decoded FSM"),
                             ("rtl/b/b.sv", "2", "2", "line", "reached after all")])
    cases = [
        ("the case default excluded: pass", d_full, e_case, 0),
        ("unit c (functions only, no point) never compiled: fail", d_full, e_case, 1, ver_ab),
        ("one case item of two missed (b 50 % of branches): fail", d_full, e_none, 1),
        ("unit b without data (a at 100 %): fail", d_no_b, e_none, 1),
        ("an exclusion that names no point: fail", d_full, e_stale, 1),
        ("an exclusion of a point that counted: fail", d_full, e_hit, 1),
        ("an unparsed data line: fail", d_bad, e_case, 1),
    ]
    bad = 0
    for i, (what, d, e, want, *ver) in enumerate(cases):
        out = os.path.join(root, f"out{i}")
        got = main(["--data", d, "--exclude", e, "--out", out, "--target", "90",
                    "--rtl", root, "--filelist", "rtl/vtm.f",
                    "--compiled", ver[0] if ver else ver_all])
        ok = got == want
        bad += 0 if ok else 1
        print(f"coverage selftest: {what}: exit {got} ({'ok' if ok else 'WRONG'})")
    with open(os.path.join(root, "out3", "coverage.rst"), encoding="utf-8") as f:
        if not re.search(r"^b\s+no data", f.read(), flags=re.M):
            print("coverage selftest: unit b not listed as 'no data' (WRONG)")
            bad += 1
    print("coverage selftest: " + ("PASSED" if bad == 0 else f"FAILED ({bad} wrong)"))
    return 0 if bad == 0 else 1


if __name__ == "__main__":
    if len(sys.argv) == 3 and sys.argv[1] == "--selftest":
        sys.exit(selftest(sys.argv[2]))
    sys.exit(main())
