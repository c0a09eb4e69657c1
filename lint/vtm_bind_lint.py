#!/usr/bin/env python3
"""Bind check of the simulator builds (make lint-binds).

Verilator and slang both create an implicit net for a name in a port connection that does not
exist in the scope, so a bind whose checker port names a signal that its target module does not
have (a misnamed or renamed register) compiles, and the checker watches a constant net. This
script takes each simulator build's own Verilator command (make -n -B <build target>: the same
files, defines, include folders, parameters and top module), and elaborates it with slang as one
compilation unit with `default_nettype none in front, so that every implicit net is an error
("use of undeclared identifier"). Any slang error fails the check, and so does a build target
without a Verilator command, or one whose command cannot be parsed.

Usage: vtm_bind_lint.py --make make --verilator verilator --slang slang --nettype FILE
           [--make-arg ARG]... TARGET...
"""

import argparse
import os
import re
import shlex
import subprocess
import sys

# Verilator options that take a value and say nothing about the design.
SKIP_WITH_VALUE = {
    "-Mdir", "-o", "-CFLAGS", "-LDFLAGS", "-LDLIBS", "-MAKEFLAGS", "--build-jobs", "-j",
    "--output-groups", "--x-initial", "--x-assign", "--prefix", "--threads", "--timescale",
    "--coverage-max-width", "--unroll-count", "--top",
}
SOURCE_EXT = (".sv", ".v", ".svh", ".vh")
# Waived, as they concern no bind (each reported as a testbench finding):
#   range-oob: the tile-buffer testbench's command driver takes bits 130:0 of a 128-bit random
#     word for a garbage command (dv/tests/tilebuf/tilebuf_cmd_driver.svh, garbage()); its top
#     three bits are out of range. Verilator's SELRANGE is off in the simulator builds.
WAIVERS = ["-Wno-range-oob"]
END_TOKENS = {"||", "&&", ";", "|", "}"}


def verilator_cmds(make, make_args, target, verilator):
    """The Verilator command lines that make would run for target (dry run, all out of date)."""
    res = subprocess.run([make, "-n", "-B", "--no-print-directory"] + make_args + [target],
                         capture_output=True, text=True, check=False)
    if res.returncode != 0:
        raise RuntimeError(f"make -n {target} failed:\n{res.stderr}")
    cmds = []
    for line in res.stdout.splitlines():
        try:
            toks = shlex.split(line)
        except ValueError as err:
            raise RuntimeError(f"{target}: cannot parse: {line[:200]} ({err})") from err
        starts = [i for i, t in enumerate(toks) if os.path.basename(t) == verilator]
        if not starts:
            continue
        words = []
        for tok in toks[starts[0] + 1:]:
            if tok in END_TOKENS or tok.startswith(">") or tok.startswith("2>"):
                break
            words.append(tok)
        cmds.append(words)
    return cmds


def slang_args(words):
    """slang arguments of one Verilator command: sources, lists, defines, include folders,
    parameters and the top module."""
    args = []
    top = None
    i = 0
    while i < len(words):
        w = words[i]
        if w == "-f" and i + 1 < len(words):
            args += ["-f", words[i + 1]]
            i += 2
            continue
        if w == "--top-module" and i + 1 < len(words):
            top = words[i + 1]
            i += 2
            continue
        if w in SKIP_WITH_VALUE:
            i += 2
            continue
        if w.startswith("+define+") or w.startswith("+incdir+") or w.startswith("-G"):
            args.append(w)
        elif not w.startswith("-") and not w.startswith("+") and w.endswith(SOURCE_EXT):
            args.append(w)
        i += 1
    return args, top


def sby_jobs(path):
    """The read_slang calls of a SymbiYosys file, as (label, slang arguments, top): file names
    mapped to their paths through the [files] section, -f lists of [file ...] sections expanded,
    -D and -G options kept. A proof that also reads Verilog of Yosys's own (read_verilog, e.g.
    $global_clock) is elaborated with --ignore-unknown-modules, for the modules of that file."""
    sections = {}
    name = None
    for line in open(path, encoding="utf-8"):
        line = line.rstrip("\n")
        if line.startswith("[") and line.endswith("]"):
            name = line[1:-1].strip()
            sections[name] = []
        elif name is not None:
            sections[name].append(line)
    base = os.path.dirname(path)
    files = {}
    for line in sections.get("files", []):
        line = line.strip()
        if line and not line.startswith("#"):
            files[os.path.basename(line)] = os.path.normpath(os.path.join(base, line))
    inline = {n.split(None, 1)[1]: body for n, body in sections.items() if n.startswith("file ")}

    jobs = []
    calls = []
    has_verilog = False
    for line in sections.get("script", []):
        m = re.match(r"^\s*([\w!,]+):\s*(.*)$", line)
        label, cmd = (m.group(1), m.group(2)) if m else ("", line)
        toks = shlex.split(cmd, comments=True)
        if not toks:
            continue
        # read_verilog sources are Yosys's own (e.g. $global_clock): not part of a slang call.
        if toks[0] == "read_verilog":
            has_verilog = True
        elif toks[0] == "read_slang":
            calls.append((label.strip(), toks[1:]))
    for label, toks in calls:
        flat = list(toks)
        i = 0
        expanded = []
        while i < len(flat):
            if flat[i] == "-f" and i + 1 < len(flat):
                body = inline.get(flat[i + 1])
                if body is None:
                    raise RuntimeError(f"{path}: list {flat[i + 1]} not found")
                for bl in body:
                    expanded += shlex.split(bl, comments=True)
                i += 2
            else:
                expanded.append(flat[i])
                i += 1
        args = ["--ignore-unknown-modules"] if has_verilog else []
        top = None
        i = 0
        while i < len(expanded):
            tok = expanded[i]
            if tok in ("-G", "-D") and i + 1 < len(expanded):
                args.append(("-G" if tok == "-G" else "+define+") + expanded[i + 1])
                i += 2
                continue
            if tok == "--top" and i + 1 < len(expanded):
                top = expanded[i + 1]
                i += 2
                continue
            if not tok.startswith("-"):
                args.append(files.get(tok, tok))
            i += 1
        jobs.append((f"{os.path.basename(path)}{':' + label if label else ''}", args, top))
    return jobs


def run_slang(opt, what, args, top):
    """Elaborates one build with slang; True when it has no error."""
    cmd = [opt.slang, "--quiet", "--single-unit", "--relax-enum-conversions",
           "--timescale", "1ns/1ps", "--error-limit", "50"] + WAIVERS + \
        [opt.nettype] + args + (["--top", top] if top else [])
    res = subprocess.run(cmd, capture_output=True, text=True, check=False)
    errors = [ln for ln in (res.stdout + res.stderr).splitlines() if "error:" in ln]
    if res.returncode != 0 or errors:
        print(f"bind lint: {what} (top {top}) failed:")
        print(res.stdout + res.stderr)
        return False
    print(f"bind lint: {what} (top {top}) ok")
    return True


def main():
    ap = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    ap.add_argument("--make", default="make")
    ap.add_argument("--make-arg", action="append", default=[])
    ap.add_argument("--verilator", default="verilator")
    ap.add_argument("--slang", default="slang")
    ap.add_argument("--nettype", required=True, help="file with `default_nettype none")
    ap.add_argument("--sby", action="append", default=[], help="SymbiYosys file to check too")
    ap.add_argument("targets", nargs="+")
    opt = ap.parse_args()

    failed = []
    for target in opt.targets:
        try:
            cmds = verilator_cmds(opt.make, opt.make_arg, target, os.path.basename(opt.verilator))
        except RuntimeError as err:
            print(f"bind lint: {err}")
            failed.append(target)
            continue
        if not cmds:
            print(f"bind lint: {target}: no Verilator command found")
            failed.append(target)
            continue
        for words in cmds:
            args, top = slang_args(words)
            if top is None:
                print(f"bind lint: {target}: Verilator command without --top-module")
                failed.append(target)
                continue
            if not run_slang(opt, target, args, top):
                failed.append(target)
    for sby in opt.sby:
        try:
            jobs = sby_jobs(sby)
        except (RuntimeError, OSError, ValueError) as err:
            print(f"bind lint: {sby}: {err}")
            failed.append(sby)
            continue
        if not jobs:
            print(f"bind lint: {sby}: no read_slang call found")
            failed.append(sby)
        for what, args, top in jobs:
            if not run_slang(opt, what, args, top):
                failed.append(what)
    if failed:
        print(f"bind lint: {len(failed)} build(s) failed: {' '.join(sorted(set(failed)))}")
        return 1
    print(f"bind lint: {len(opt.targets)} builds and {len(opt.sby)} proof files, no implicit net,"
          " no error")
    return 0


if __name__ == "__main__":
    sys.exit(main())
