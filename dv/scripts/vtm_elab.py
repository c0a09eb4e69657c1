#!/usr/bin/env python3
"""Hierarchical elaboration check of one top (Yosys with read_slang), without flattening it.

Step 0, read: read_slang --keep-hierarchy elaborates the design with one module per instance
(read_slang names each after its instance path), and the design is written as RTLIL. Instances
whose modules are identical are then merged: from the leaves up, two modules are one when their
RTLIL is the same text after the numbers in Yosys-generated names ($...) are renumbered in order
of first use and each submodule type is replaced by its merged module. Such modules differ only in
the names of generated wires and cells, so every check below finds in one of them exactly what it
finds in the other; the four lanes of the macro-cell top, for example, are checked once. The
merged design is written as RTLIL, with the number of modules before and after.

Step 1, every merged module once: hierarchy -check, proc and opt_clean, and in every module: no
latch cell ($dlatch, $adlatch, $dlatchsr, $sr) and `check -assert -noinit` (combinational loop
inside the module, a wire with two or more drivers, a used wire with no driver; a wire of a
module that two submodule outputs, or a submodule output and the module's own logic, drive is a
conflict there). The design is written as RTLIL.

Step 2, combinational loops through module boundaries: from the leaves to the top, each module
is reduced to its port-to-port combinational skeleton, and each parent is checked with its
children's skeletons flattened into it. For a module: its submodule instances (already reduced)
are flattened into it, `check -assert -noinit` runs on the result (a loop that closes inside
this module through any depth of submodules is found here), then every flip-flop and clocked
memory read port is removed and every cell that is not both in the combinational output cone
of an input port and in the combinational input cone of an output port is removed; the wires
those cells drove are tied to 0 (they do not depend on an input of the module in the same
cycle). What is left is exactly the logic on combinational paths from the module's inputs to
its outputs, so a loop through the boundary of any instance is a loop in some parent's check.
The top is checked last, with the whole design's skeleton flattened into it.

A failed step, a missing tool, an unreadable report or a Yosys error fails (exit 1).
"""
import argparse
import hashlib
import os
import re
import resource
import subprocess
import sys
import time

# Flip-flop cell types after proc (and those read_slang emits directly).
FF_TYPES = ["$dff", "$dffe", "$adff", "$adffe", "$sdff", "$sdffe", "$sdffce", "$dffsr",
            "$dffsre", "$aldff", "$aldffe", "$ff"]
LATCH_TYPES = ["$dlatch", "$adlatch", "$dlatchsr", "$sr"]


def cpu_seconds():
    """CPU seconds (user and system) of this process and its finished children."""
    own = resource.getrusage(resource.RUSAGE_SELF)
    kids = resource.getrusage(resource.RUSAGE_CHILDREN)
    return own.ru_utime + own.ru_stime + kids.ru_utime + kids.ru_stime


def yosys(script_path, log_path):
    start = time.time()
    rc = subprocess.run(["yosys", "-q", "-l", log_path, "-s", script_path],
                        stdout=subprocess.DEVNULL, stderr=subprocess.STDOUT).returncode
    return rc, time.time() - start


def sel_name(mod):
    # Module names of derived modules hold '$' and '.'; select takes them escaped with a
    # backslash prefix when they do not start with '$'.
    return mod if mod.startswith("$") else "\\" + mod


def parse_stat(path):
    """Module -> list of submodule types, from Yosys `stat` output."""
    subs = {}
    cur = None
    with open(path, encoding="utf-8", errors="replace") as f:
        for line in f:
            if line.startswith("==="):
                # "=== <module> ===", or "=== design hierarchy ===" (not a module)
                m = re.match(r"^=== (\S+) ===\s*$", line)
                cur = m.group(1) if m else None
                if cur is not None:
                    subs[cur] = []
                continue
            if cur is None:
                continue
            m = re.match(r"^\s+(\d+)\s+(\S+)\s*$", line)
            if m and not m.group(2).startswith("$"):
                subs[cur].append(m.group(2))
    return subs


def bottom_up(subs, top):
    order = []
    seen = set()

    def visit(mod):
        if mod in seen:
            return
        seen.add(mod)
        for child in subs.get(mod, []):
            if child in subs:
                visit(child)
        order.append(mod)

    visit(top)
    return order


def read_rtlil_modules(path):
    """RTLIL file -> (lines outside modules, {module: (attribute lines, body lines)})."""
    outside = []
    mods = {}
    pending = []
    cur = None
    body = []
    with open(path, encoding="utf-8") as f:
        for line in f:
            if cur is None:
                if line.startswith("module "):
                    cur = line.split()[1]
                    body = []
                    hdr, pending = pending, []
                elif line.startswith("attribute "):
                    pending.append(line)
                else:
                    outside.extend(pending)
                    pending = []
                    outside.append(line)
            elif line == "end\n":
                mods[cur] = (hdr, body)
                cur = None
            else:
                body.append(line)
    if cur is not None or pending:
        raise ValueError("unterminated module or stray attribute in %s" % path)
    return outside, mods


CELL_RE = re.compile(r"^(\s*cell )(\S+)( .*\n)$")
AUTO_NUM_RE = re.compile(r"\$(\d+)")


def merge_identical(src, dst, top):
    """Write to dst the design of src with identical modules merged; returns (before, after)."""
    outside, mods = read_rtlil_modules(src)
    top = "\\" + top
    if top not in mods:
        raise ValueError("top %s not in %s" % (top, src))
    kids = {}
    for mod, (_, body) in mods.items():
        kids[mod] = sorted({m.group(2) for m in map(CELL_RE.match, body)
                            if m and m.group(2) in mods})
    order = bottom_up(kids, top)
    merged = {}  # module -> the module that stands for it
    first = {}  # normalized text -> that module
    for mod in order:
        hdr, body = mods[mod]
        numbers = {}

        def renumber(m):
            return "$%d" % numbers.setdefault(m.group(1), len(numbers))

        text = []
        for line in body:
            m = CELL_RE.match(line)
            if m and m.group(2) in mods:
                line = m.group(1) + merged[m.group(2)] + m.group(3)
            text.append(AUTO_NUM_RE.sub(renumber, line))
        if mod == top:
            key = "top"
        else:
            key = hashlib.sha256("".join(hdr + text).encode()).hexdigest()
        merged[mod] = first.setdefault(key, mod)
    keep = [mod for mod in order if merged[mod] == mod]
    with open(dst, "w", encoding="utf-8") as f:
        f.writelines(outside)
        for mod in keep:
            hdr, body = mods[mod]
            f.writelines(hdr)
            f.write("module %s\n" % mod)
            for line in body:
                m = CELL_RE.match(line)
                if m and m.group(2) in mods:
                    line = m.group(1) + merged[m.group(2)] + m.group(3)
                f.write(line)
            f.write("end\n")
    return len(order), len(keep)


# Self-test designs: a leaf inverts its input i to o (combinational) and registers j to q; the
# parent passes its input a to both; the top has two parents, u_mid0 fed from the registered
# output z of u_mid1, and u_mid1 fed from its own output y (a loop through two levels of
# hierarchy) or, without a loop, from its own z. The two parents and their leaves are identical
# modules, merged in step 0 (the self-test checks that they were), so the loop runs through a
# module that stands for both instances.
SELFTEST = """module vtm_elab_leaf (input logic clk, input logic i, input logic j, output logic o,
  output logic q);
  logic r;
  always_ff @(posedge clk) r <= j;
  assign q = r;
  assign o = ~i;
endmodule
module vtm_elab_mid (input logic clk, input logic a, output logic y, output logic z);
  vtm_elab_leaf u_leaf (.clk(clk), .i(a), .j(a), .o(y), .q(z));
endmodule
module vtm_elab_top (input logic clk, output logic out);
  logic y0;
  logic z0;
  logic y1;
  logic z1;
  vtm_elab_mid u_mid0 (.clk(clk), .a(z1), .y(y0), .z(z0));
  vtm_elab_mid u_mid1 (.clk(clk), .a(%s), .y(y1), .z(z1));
  assign out = y0 ^ z0 ^ y1;
endmodule
"""


def selftest(out):
    """The loop design must fail in step 2 with a loop found; the other must pass; in both the
    five instance modules (top, two parents, two leaves) must be merged into three."""
    os.makedirs(out, exist_ok=True)
    ok = True
    for name, src, want_fail in (("loop", "y1", True), ("noloop", "z1", False)):
        sv = os.path.join(out, name + ".sv")
        fl = os.path.join(out, name + ".f")
        with open(sv, "w", encoding="utf-8") as f:
            f.write(SELFTEST % src)
        with open(fl, "w", encoding="utf-8") as f:
            f.write(os.path.abspath(sv) + "\n")
        res = subprocess.run([sys.executable, os.path.abspath(__file__), "--top", "vtm_elab_top",
                              "--filelist", fl, "--out", os.path.join(out, name)],
                             stdout=subprocess.PIPE, stderr=subprocess.STDOUT, text=True)
        rc = res.returncode
        if "5 instance modules, 3 after merging identical ones" not in res.stdout:
            print("elab-selftest: %s: the identical instances were not merged" % name)
            ok = False
        log2 = os.path.join(out, name, "vtm_elab_top.step2.log")
        found = False
        if os.path.exists(log2):
            with open(log2, encoding="utf-8", errors="replace") as f:
                found = "found logic loop" in f.read()
        if want_fail and not (rc != 0 and found):
            print("elab-selftest: the loop through two levels of hierarchy was not found")
            ok = False
        if not want_fail and rc != 0:
            print("elab-selftest: the design without a loop failed, see %s" % out)
            ok = False
    if ok:
        print("elab-selftest: ok (loop through two levels of merged instances found, no loop "
              "reported without one)")
    return 0 if ok else 1


def main():
    ap = argparse.ArgumentParser()
    ap.add_argument("--top")
    ap.add_argument("--filelist")
    ap.add_argument("--out", help="folder for scripts, logs and the RTLIL")
    ap.add_argument("--selftest", metavar="DIR", help="run the self-test in DIR")
    args = ap.parse_args()
    if args.selftest:
        return selftest(args.selftest)
    if not (args.top and args.filelist and args.out):
        ap.error("--top, --filelist and --out are required")
    os.makedirs(args.out, exist_ok=True)
    top = args.top
    il = os.path.join(args.out, top + ".il")
    stat = os.path.join(args.out, top + ".stat")
    for f in (il, stat):
        if os.path.exists(f):
            os.remove(f)

    # Step 0
    raw = os.path.join(args.out, top + ".raw.il")
    merged_il = os.path.join(args.out, top + ".merged.il")
    for f in (raw, merged_il):
        if os.path.exists(f):
            os.remove(f)
    s0 = os.path.join(args.out, top + ".step0.ys")
    with open(s0, "w", encoding="utf-8") as f:
        f.write("read_slang --keep-hierarchy -f %s --top %s\n" % (args.filelist, top))
        f.write("hierarchy -check -top %s\n" % top)
        f.write("write_rtlil %s\n" % raw)
    log0 = os.path.join(args.out, top + ".step0.log")
    rc, secs = yosys(s0, log0)
    if rc != 0 or not os.path.exists(raw):
        print("elab %s: step 0 (read) failed, see %s" % (top, log0))
        return 1
    t0 = time.time()
    try:
        n_inst, n_mod = merge_identical(raw, merged_il, top)
    except (OSError, ValueError) as e:
        print("elab %s: step 0 (merge of identical modules) failed: %s" % (top, e))
        return 1
    print("elab %s: step 0 ok, %d instance modules, %d after merging identical ones, %.0f s"
          % (top, n_inst, n_mod, secs + time.time() - t0))

    # Step 1
    s1 = os.path.join(args.out, top + ".step1.ys")
    with open(s1, "w", encoding="utf-8") as f:
        f.write("read_rtlil %s\n" % merged_il)
        f.write("hierarchy -check -top %s\n" % top)
        f.write("proc\nopt_clean\n")
        f.write("select -assert-none %s\n" % " ".join("t:" + t for t in LATCH_TYPES))
        f.write("check -assert -noinit\n")
        f.write("tee -q -o %s stat\n" % stat)
        f.write("write_rtlil %s\n" % il)
    log1 = os.path.join(args.out, top + ".step1.log")
    rc, secs = yosys(s1, log1)
    if rc != 0 or not os.path.exists(il) or not os.path.exists(stat):
        print("elab %s: step 1 (per-module check) failed, see %s" % (top, log1))
        return 1
    subs = parse_stat(stat)
    if top not in subs:
        print("elab %s: top not found in %s" % (top, stat))
        return 1
    order = bottom_up(subs, top)
    print("elab %s: step 1 ok, %d modules, %.0f s" % (top, len(order), secs))

    # Step 2, by level (a module's level is one more than its children's highest; leaves are
    # level 0): all modules of one level are flattened, checked and reduced together, so that
    # each module is handled once and the number of Yosys commands grows with the depth only.
    level = {}
    for mod in order:
        kids = [c for c in subs.get(mod, []) if c in subs]
        level[mod] = 1 + max(level[c] for c in kids) if kids else 0
    top_level = level[top]
    s2 = os.path.join(args.out, top + ".step2.ys")
    ff_sel = " ".join("t:" + t for t in FF_TYPES)
    with open(s2, "w", encoding="utf-8") as f:
        f.write("read_rtlil %s\n" % il)
        for lv in range(top_level + 1):
            mods = [m for m in order if level[m] == lv]
            if lv == top_level and mods != [top]:
                print("elab %s: modules at the level of the top (test error)" % top)
                return 1
            f.write("setattr -mod -set vtm_elab_lv%d 1 %s\n"
                    % (lv, " ".join(sel_name(m) for m in mods)))
        for lv in range(top_level + 1):
            grp = "A:vtm_elab_lv%d" % lv
            if lv > 0:
                f.write("flatten %s\n" % grp)
            f.write("check -assert -noinit %s\n" % grp)
            if lv == top_level:
                continue
            # Reduce every module of the level to its port-to-port combinational skeleton.
            f.write("delete %s\n" % " ".join(grp + "/" + t for t in ff_sel.split()))
            f.write("delete %s/t:$memrd_v2 %s/r:CLK_ENABLE=1 %%i\n" % (grp, grp))
            f.write("delete %s/t:$memrd %s/r:CLK_ENABLE=1 %%i\n" % (grp, grp))
            f.write("delete %s/t:$memwr_v2 %s/t:$memwr %s/t:$meminit_v2 %s/t:$meminit\n"
                    % (grp, grp, grp, grp))
            f.write("select -set fw %s/i:* %%co*\n" % grp)
            f.write("select -set bw %s/o:* %%ci*\n" % grp)
            f.write("select -set keep @fw @bw %i\n")
            f.write("delete %s/t:* @keep %%d\n" % grp)
            f.write("opt_clean %s\n" % grp)
            f.write("setundef -undriven -zero %s\n" % grp)
    log2 = os.path.join(args.out, top + ".step2.log")
    rc, secs = yosys(s2, log2)
    if rc != 0:
        print("elab %s: step 2 (loops through module boundaries) failed, see %s" % (top, log2))
        return 1
    print("elab %s: step 2 ok, loops through module boundaries checked, %.0f s" % (top, secs))
    print("elab %s: %.0f CPU seconds in all steps" % (top, cpu_seconds()))
    return 0


if __name__ == "__main__":
    sys.exit(main())
