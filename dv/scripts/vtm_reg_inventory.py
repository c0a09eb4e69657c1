#!/usr/bin/env python3
"""Register and operator inventory of one design, per module instance, from its RTL.

Runs Yosys (read_slang as the layout flow calls it, hierarchy, proc, opt -fast: constant and unused flops removed, the
hierarchy kept, one module per instance) and reads the netlist it writes as JSON. Prints, per
module: the flip-flop bits by register (the signal a flop drives, indices dropped), the bits of
the inferred memories (flop arrays such as a FIFO's buffer: flops after synthesis), the bits of
the word-level multiplexers ($mux, $pmux, $bmux, $shiftx, $demux) and the arithmetic and compare
operators with their widths. These are RTL counts (before technology mapping), for the area
breakdown; the cell counts come from the synthesis (make syn-lane-level SYN_LANE_HIER=1).
Fails when Yosys fails or writes no netlist.
usage: vtm_reg_inventory.py --top TOP --out DIR [--param NAME=VALUE ...] FILELIST...
"""
import argparse
import json
import re
import subprocess
import sys
from collections import defaultdict
from pathlib import Path

FLOPS = {"$dff", "$dffe", "$adff", "$adffe", "$sdff", "$sdffe", "$sdffce", "$aldff",
         "$aldffe", "$dffsr", "$dffsre"}
MUXES = {"$mux", "$pmux", "$bmux", "$shiftx", "$demux", "$bwmux"}
ARITH = {"$add", "$sub", "$neg", "$mul", "$lt", "$le", "$gt", "$ge", "$eq", "$ne", "$macc",
         "$alu", "$shl", "$shr", "$sshl", "$sshr"}


def run_yosys(args):
    out = Path(args.out)
    out.mkdir(parents=True, exist_ok=True)
    flist = " ".join(f"-f {f}" for f in args.filelist)
    params = " ".join(f"-G {p}" for p in args.param)
    script = (f"read_slang -D SYNTHESIS --keep-hierarchy --ignore-assertions {flist} "
              f"--top {args.top} {params}; "
              f"hierarchy -check -top {args.top}; proc; opt -fast; opt_clean -purge; "
              f"write_json {out}/netlist.json")
    res = subprocess.run(["yosys", "-q", "-l", str(out / "yosys.log"), "-p", script],
                         check=False)
    if res.returncode != 0 or not (out / "netlist.json").is_file():
        sys.exit(f"vtm_reg_inventory: Yosys failed, see {out}/yosys.log")
    return json.loads((out / "netlist.json").read_text())


def bit_names(mod):
    """Map each signal bit to the most readable name that carries it."""
    names = {}
    for name, net in mod["netnames"].items():
        hidden = name.startswith("$") or net.get("hide_name", 0)
        for bit in net["bits"]:
            if isinstance(bit, str):
                continue
            old = names.get(bit)
            if old is None or (old[0] and not hidden) or (old[0] == hidden and
                                                          len(name) < len(old[1])):
                names[bit] = (hidden, name)
    return {b: n for b, (_, n) in names.items()}


def base(name):
    name = re.sub(r"\[[^\]]*\]", "", name)
    return name.lstrip("\\")


def main():
    ap = argparse.ArgumentParser()
    ap.add_argument("--top", required=True)
    ap.add_argument("--out", required=True)
    ap.add_argument("--param", action="append", default=[])
    ap.add_argument("filelist", nargs="+")
    args = ap.parse_args()
    design = run_yosys(args)
    total = 0
    for mname, mod in sorted(design["modules"].items()):
        if mod.get("attributes", {}).get("blackbox"):
            continue
        names = bit_names(mod)
        regs = defaultdict(int)
        mux_bits = 0
        mems = {base(name): int(mem["width"]) * int(mem["size"])
                for name, mem in mod.get("memories", {}).items()}
        ops = defaultdict(int)
        subs = []
        for cname, cell in mod["cells"].items():
            typ = cell["type"]
            if typ in FLOPS:
                for bit in cell["connections"]["Q"]:
                    regs[base(names.get(bit, cname))] += 1
            elif typ in MUXES:
                mux_bits += len(cell["connections"]["Y"])
            elif typ in ARITH:
                width = len(cell["connections"]["Y"])
                if typ in ("$lt", "$le", "$gt", "$ge", "$eq", "$ne"):
                    width = max(len(cell["connections"]["A"]), len(cell["connections"]["B"]))
                ops[f"{typ[1:]}{width}"] += 1
            elif not typ.startswith("$"):
                subs.append(f"{cname.lstrip(chr(92))}:{typ}")
        fbits = sum(regs.values()) + sum(mems.values())
        total += fbits
        print(f"module {mname}: flop bits {fbits} (memories {sum(mems.values())}), "
              f"mux bits {mux_bits}")
        for sub in sorted(subs):
            print(f"  instance {sub}")
        for reg, bits in sorted(regs.items(), key=lambda kv: -kv[1]):
            print(f"  reg {reg}: {bits}")
        for mem, bits in sorted(mems.items(), key=lambda kv: -kv[1]):
            print(f"  memory {mem}: {bits}")
        if ops:
            print("  operators " + ", ".join(f"{k} x{v}" for k, v in sorted(ops.items())))
    print(f"total flop bits {total}")


if __name__ == "__main__":
    main()
