#!/usr/bin/env python3
"""Register and operator inventory of one design, per module instance, from its RTL.

Runs Yosys (read_slang as the layout flow calls it, hierarchy, proc, opt -fast: constant and
unused flops removed, the hierarchy kept, one module per instance) and reads the netlist it
writes as JSON. Prints, per module: the flip-flop bits by register (the signal a flop drives,
indices dropped), the bits of the inferred memories (flop arrays such as a FIFO's buffer: flops
after synthesis; a memory that is never written, such as a one-entry vtm_fifo's unused buffer,
is not counted), the bits of the word-level multiplexers ($mux, $pmux, $bmux, $shiftx, $demux)
and the arithmetic and compare operators with their widths. With --summary, a table by module
type follows: instances, flop bits, multiplexer bits and the summed widths of the operators.
With --flat the design is flattened first (as a flat synthesis sees it: flops that are constant
through the hierarchy, such as R and z rows that a stage drives 0, are removed), and the flop
bits are listed by instance path (indices dropped, so the seven level stages are one line).
These are RTL counts (before technology mapping), for the area breakdown; the cell counts come
from the synthesis (make syn-lane-level SYN_LANE_HIER=1). Fails when Yosys fails or writes no
netlist.
usage: vtm_reg_inventory.py --top TOP --out DIR [--param NAME=VALUE ...] [--summary] [--flat]
       FILELIST...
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
    keep = "" if args.flat else "--keep-hierarchy "
    script = (f"read_slang -D SYNTHESIS {keep}--ignore-assertions {flist} "
              f"--top {args.top} {params}; "
              f"hierarchy -check -top {args.top}; proc; opt -fast; "
              f"{'opt_clean' if args.flat else 'opt_clean -purge'}; "
              f"write_json {out}/netlist.json")
    res = subprocess.run(["yosys", "-q", "-l", str(out / "yosys.log"), "-p", script],
                         check=False)
    if res.returncode != 0 or not (out / "netlist.json").is_file():
        sys.exit(f"vtm_reg_inventory: Yosys failed, see {out}/yosys.log")
    return json.loads((out / "netlist.json").read_text())


def bit_names(mod):
    """Map each signal bit to the most readable name that carries it: a visible name first, then
    the deepest in the hierarchy (in a flattened design the register's own module, not the
    parent's wire on its output port), then the shortest."""
    names = {}
    for name, net in mod["netnames"].items():
        hidden = name.startswith("$") or ".$" in name or net.get("hide_name", 0)
        rank = (hidden, -base(name).count("."), len(name))
        for bit in net["bits"]:
            if isinstance(bit, str):
                continue
            old = names.get(bit)
            if old is None or rank < old[0]:
                names[bit] = (rank, name)
    return {b: n for b, (_, n) in names.items()}


def base(name):
    name = re.sub(r"\[[^\]]*\]", "", name)
    return name.lstrip("\\")


def flat_report(design):
    """Flop bits of the flattened top by instance path and register."""
    mod = next(m for m in design["modules"].values()
               if not m.get("attributes", {}).get("blackbox"))
    names = bit_names(mod)
    by_inst = defaultdict(lambda: defaultdict(int))
    mux_bits = 0
    for cname, cell in mod["cells"].items():
        if cell["type"] in FLOPS:
            for bit in cell["connections"]["Q"]:
                path = base(names.get(bit, cname))
                inst, _, reg = path.rpartition(".")
                by_inst[inst or "(top)"][reg] += 1
        elif cell["type"] in MUXES:
            mux_bits += len(cell["connections"]["Y"])
    written = {cell["parameters"].get("MEMID", "").lstrip("\\")
               for cell in mod["cells"].values()
               if cell["type"] in ("$memwr", "$memwr_v2") and
               any(b != "0" for b in cell["connections"].get("EN", []))}
    for name, mem in mod.get("memories", {}).items():
        if name.lstrip("\\") not in written:
            continue
        inst, _, reg = base(name).rpartition(".")
        by_inst[inst or "(top)"][reg] += int(mem["width"]) * int(mem["size"])
    total = 0
    for inst, regs in sorted(by_inst.items()):
        bits = sum(regs.values())
        total += bits
        top = ", ".join(f"{r} {b}" for r, b in sorted(regs.items(), key=lambda kv: -kv[1])[:4])
        print(f"{inst}: flop bits {bits} ({top})")
    print(f"total flop bits {total}, mux bits {mux_bits} (flat)")


def main():
    ap = argparse.ArgumentParser()
    ap.add_argument("--top", required=True)
    ap.add_argument("--out", required=True)
    ap.add_argument("--param", action="append", default=[])
    ap.add_argument("--summary", action="store_true")
    ap.add_argument("--flat", action="store_true")
    ap.add_argument("filelist", nargs="+")
    args = ap.parse_args()
    design = run_yosys(args)
    if args.flat:
        flat_report(design)
        return
    total = 0
    by_type = defaultdict(lambda: [0, 0, 0, 0])
    for mname, mod in sorted(design["modules"].items()):
        if mod.get("attributes", {}).get("blackbox"):
            continue
        names = bit_names(mod)
        regs = defaultdict(int)
        mux_bits = 0
        written = {cell["parameters"].get("MEMID", "").lstrip("\\")
                   for cell in mod["cells"].values()
                   if cell["type"] in ("$memwr", "$memwr_v2") and
                   any(b != "0" for b in cell["connections"].get("EN", []))}
        mems = {base(name): int(mem["width"]) * int(mem["size"])
                for name, mem in mod.get("memories", {}).items()
                if name.lstrip("\\") in written}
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
        row = by_type[mname.split("$")[0]]
        row[0] += 1
        row[1] += fbits
        row[2] += mux_bits
        row[3] += sum(int(re.sub(r"^[a-z]+", "", k)) * v for k, v in ops.items())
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
    if args.summary:
        print("summary by module type: instances, flop bits, mux bits, operator bits")
        for typ, (n, fb, mb, ob) in sorted(by_type.items(), key=lambda kv: -kv[1][1]):
            print(f"  {typ:24s} {n:4d} {fb:8d} {mb:8d} {ob:8d}")


if __name__ == "__main__":
    main()
