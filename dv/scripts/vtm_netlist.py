#!/usr/bin/env python3
"""Gate-level netlist of one unit for netlist simulation (make netlist-qr, make netlist-lane).

Yosys reads the unit's file lists the way the layout flow does (syn/flist.sh expands them;
read_slang with -D SYNTHESIS --keep-hierarchy --compat=vcs --ignore-assertions, the flow's own
options), with the given top-level parameters (-G) and the rtl/common RAM wrappers as black
boxes (their behavioural RTL is simulated beside the netlist). Then, on the flattened design,
each --probe INTERNAL=PORT makes the internal net INTERNAL an output port PORT (observation
points that a testbench reads inside the unit; the netlist's other outputs do not change),
`synth -top <top> -flatten` maps everything to Yosys's generic gates (with -noabc unless --abc
is given), the module is renamed <top>_gates (or --name) and written with write_verilog -noattr
to <out>/<name>.sv. A wrapper under dv/netlist gives it back the unit's name, parameters and
ports.

--tb-list writes the design file list of the netlist simulation: the --tb-head lines as they
are, every package file of the --tb-pkgs lists (the testbench and the checkers import them),
the netlist, then the --tb-add files.

The old netlist and list are deleted first. A Yosys error, a probe that names no net, a
finding of `check -assert` on the netlist (an undriven used net, two drivers, a loop), a cell
other than a generic gate or a black-boxed RAM wrapper, a missing or empty netlist or one
without the renamed module fails (exit 1): a missing netlist is never simulated.
"""
import argparse
import os
import re
import subprocess
import sys
import time

ROOT = os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(__file__))))
# RAM wrappers kept behavioural: black boxes in synthesis, their RTL compiled beside the netlist.
RAM_WRAPPERS = ["vtm_ram_1p", "vtm_ram_1r1w", "vtm_ram_1r1w_wm"]


def fail(msg):
    print("vtm_netlist: " + msg, file=sys.stderr)
    sys.exit(1)


def expand(lists):
    """Source files of the .f lists, through syn/flist.sh (the layout flow's expansion)."""
    res = subprocess.run([os.path.join(ROOT, "syn", "flist.sh")] + lists, cwd=ROOT,
                         capture_output=True, text=True, check=False)
    if res.returncode != 0:
        fail("cannot expand " + " ".join(lists) + ": " + res.stderr.strip())
    files = res.stdout.split()
    if not files:
        fail("the lists " + " ".join(lists) + " name no file")
    return files


def package_files(files):
    pat = re.compile(r"^\s*package\s+\w+", re.M)
    out = []
    for f in files:
        with open(f, encoding="utf-8") as fh:
            if pat.search(fh.read()):
                out.append(f)
    return out


def main():
    ap = argparse.ArgumentParser(description=__doc__.split("\n")[0])
    ap.add_argument("--top", required=True)
    ap.add_argument("--lists", required=True, nargs="+", help=".f lists, repository relative")
    ap.add_argument("--out", required=True, help="output folder")
    ap.add_argument("--param", action="append", default=[], help="NAME=VALUE (read_slang -G)")
    ap.add_argument("--probe", action="append", default=[], help="INTERNAL=PORT")
    ap.add_argument("--abc", action="store_true", help="map with ABC (default: -noabc)")
    ap.add_argument("--level", choices=["gates", "words"], default="gates",
                    help="generic gates (synth -flatten) or word-level cells (coarse passes)")
    ap.add_argument("--name", help="module name of the netlist (default: <top>_gates)")
    ap.add_argument("--yosys", default=os.environ.get("YOSYS", "yosys"), help="Yosys command")
    ap.add_argument("--tb-list", help="design file list of the simulation to write")
    ap.add_argument("--tb-head", action="append", default=[], help="line put first in the list")
    ap.add_argument("--tb-pkgs", nargs="*", default=[], help="lists whose packages go in")
    ap.add_argument("--tb-add", nargs="*", default=[], help="files put after the netlist")
    args = ap.parse_args()

    out = os.path.abspath(args.out)
    os.makedirs(out, exist_ok=True)
    gates = args.name or (args.top + "_gates")
    netlist = os.path.join(out, gates + ".sv")
    log = os.path.join(out, "yosys.log")
    script = os.path.join(out, "synth.ys")
    for stale in [netlist, netlist + ".tmp", args.tb_list]:
        if stale and os.path.exists(stale):
            os.remove(stale)

    files = expand(args.lists)
    slang = ["-D", "SYNTHESIS", "--keep-hierarchy", "--compat=vcs", "--ignore-assertions",
             "--top", args.top]
    for p in args.param:
        slang += ["-G", p]
    for m in RAM_WRAPPERS:
        slang += ["--blackboxed-module", m]
    lines = ["read_slang " + " ".join(slang + files),
             "setattr -unset init",
             "hierarchy -check -top " + args.top,
             "proc",
             "flatten"]
    # Before any optimisation: a net that the unit's own logic does not read (a field that one
    # submodule passes and the next ignores) keeps its driver only if it is a port by then.
    if args.probe:
        lines.append("cd " + args.top)
        for p in args.probe:
            internal, port = p.split("=", 1)
            # A missing internal net stops Yosys here (select -assert-count 1).
            lines.append("select -assert-count 1 w:" + internal)
            lines.append("rename -output " + internal + " " + port)
        lines.append("cd ..")
    if args.level == "gates":
        lines += ["synth -top " + args.top + " -flatten" + ("" if args.abc else " -noabc"),
                  "opt_clean -purge"]
        # Nothing but generic gates ($_..._ cells) and the RAM wrappers is left.
        left = "t:* t:$_* %d"
    else:
        # The coarse part of synth (the same passes, in its order) without alumacc, whose
        # $alu and $macc cells write_verilog cannot write as expressions; $bwmux and $demux
        # cells are mapped to word-level logic as synth's fine part does.
        lines += ["opt_expr", "opt_clean", "opt -nodffe -nosdff", "fsm", "opt", "wreduce",
                  "peepopt", "opt_clean", "share", "opt", "memory -nomap", "bwmuxmap",
                  "demuxmap", "opt_clean -purge"]
        left = "t:$alu t:$macc t:$macc_v2 t:$lcu t:$fsm t:$lut t:$sop t:$bwmux t:$demux"
    lines += [# No undriven used net (an observation port included), no net with two drivers,
              # no combinational loop in the netlist.
              "check -assert -noinit",
              "select -assert-none " + left + " " + " ".join("t:" + m + " %d"
                                                             for m in RAM_WRAPPERS),
              "tee -o " + os.path.join(out, "stat.txt") + " stat",
              "rename " + args.top + " " + gates if gates != args.top else "",
              "write_verilog -noattr " + netlist + ".tmp"]
    with open(script, "w", encoding="utf-8") as fh:
        fh.write("\n".join(lines) + "\n")

    start = time.time()
    env = dict(os.environ, TMPDIR="/tmp")
    res = subprocess.run([args.yosys, "-q", "-l", log, "-s", script], cwd=ROOT, env=env,
                         check=False)
    secs = time.time() - start
    if res.returncode != 0:
        fail("yosys failed (exit %d) after %.0f s, see %s" % (res.returncode, secs, log))
    tmp = netlist + ".tmp"
    if not os.path.isfile(tmp) or os.path.getsize(tmp) == 0:
        fail("yosys wrote no netlist, see " + log)
    with open(tmp, encoding="utf-8") as fh:
        text = fh.read()
    if not re.search(r"^module " + re.escape(gates) + r"\s*\(", text, re.M):
        fail("the netlist has no module " + gates)
    # Every cell is written as an expression or a flip-flop; an instance of a Yosys cell type
    # would have no module to simulate.
    inst = sorted(set(re.findall(r"^\s*(\\\$\w+)\s", text, re.M)))
    if inst:
        fail("the netlist instantiates Yosys cells " + " ".join(inst))
    os.rename(tmp, netlist)
    # stat prints no cells line for a module without cells.
    with open(os.path.join(out, "stat.txt"), encoding="utf-8") as fh:
        m = re.search(r"^\s+(\d+)\s+cells\s*$", fh.read(), re.M)
        cells = m.group(1) if m else "0"
    print("vtm_netlist: %s -> %s (%s %s cells, %s, yosys %.0f s)"
          % (args.top, os.path.relpath(netlist, ROOT), cells,
             "generic gate" if args.level == "gates" else "word-level",
             "abc" if args.abc and args.level == "gates" else "noabc", secs))

    if args.tb_list:
        pkgs = package_files(expand(args.tb_pkgs)) if args.tb_pkgs else []
        with open(args.tb_list, "w", encoding="utf-8") as fh:
            fh.write("// Netlist simulation of %s, written by dv/scripts/vtm_netlist.py\n"
                     % args.top)
            for line in args.tb_head + pkgs + [netlist] + args.tb_add:
                fh.write(line + "\n")


if __name__ == "__main__":
    main()
