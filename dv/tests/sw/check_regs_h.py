#!/usr/bin/env python3
"""Check sw/vtm_regs.h against rtl/pkg/vtm_pkg.sv, the authority for offsets and encodings.

Reads the register offsets, ring register offsets, descriptor word offsets, status codes, ring
states, constellations, interrupt bits, identification values and release limits from the
package, the bandwidth regulation fields, the debug windows' offsets, bit positions, counter
indices and trace event kinds,
compiles a small C program that prints the header's macros of the same meaning, and
compares the two. A missing macro, a package line that does not parse or a different value
fails. Prints one line per mismatch and "regs header check: N values match" on success.
"""
import argparse
import os
import re
import subprocess
import sys


def sv_int(text):
    text = text.strip().replace("_", "")
    m = re.fullmatch(r"(\d*)'([hdb])([0-9a-fA-F]+)", text)
    if m:
        return int(m.group(3), {"h": 16, "d": 10, "b": 2}[m.group(2)])
    m = re.fullmatch(r"'h([0-9a-fA-F]+)", text)
    if m:
        return int(m.group(1), 16)
    if re.fullmatch(r"\d+", text):
        return int(text)
    raise ValueError("cannot parse SystemVerilog number %r" % text)


def package_values(path):
    src = open(path, encoding="utf-8").read()
    want = {}
    for name, val in re.findall(r"localparam\s+[^;=]*?\b(\w+)\s*=\s*([^;]+);", src):
        val = val.strip()
        if name.startswith("REG_") or name.startswith("RR_"):
            want["VTM_" + name] = sv_int(val)
        elif name.startswith("DW_"):
            want["VTM_" + name] = sv_int(val)
        elif name in ("RING_STRIDE", "VTM_ID_VALUE", "VTM_VERSION_VALUE"):
            want[name if name.startswith("VTM_") else "VTM_" + name] = sv_int(val)
        elif name in ("NT_MAX", "NR_MAX", "G_MAX", "Y_PER_TILE", "K_LIMIT", "DESC_BYTES"):
            want["VTM_" + name] = sv_int(val)
        elif name.startswith(("CNT_", "TRC_", "CAP_", "BW_")):
            want["VTM_" + name] = sv_int(val)
        elif name.startswith("IRQ_") and name != "IRQ_NUM":
            want["VTM_" + name] = 1 << sv_int(val)
    for enum_body, prefix in (("vtm_status_e", "ST_"), ("vtm_ring_state_e", "RING_"),
                              ("vtm_mod_e", "MOD_"), ("vtm_trc_kind_e", "TRC_KIND_")):
        m = re.search(r"typedef\s+enum[^{]*\{([^}]*)\}\s*" + enum_body + r"\s*;", src)
        if not m:
            raise ValueError("enum %s not found in the package" % enum_body)
        for name, val in re.findall(r"\b(\w+)\s*=\s*([0-9]+'[hdb][0-9a-fA-F_]+)", m.group(1)):
            if not name.startswith(prefix):
                raise ValueError("unexpected enum item %s" % name)
            want["VTM_" + name] = sv_int(val)
    return want


def header_values(header, names, build):
    os.makedirs(build, exist_ok=True)
    c_path = os.path.join(build, "regs_h_values.c")
    exe = os.path.join(build, "regs_h_values")
    with open(c_path, "w", encoding="utf-8") as f:
        f.write("#include <stdio.h>\n#include \"%s\"\nint main(void) {\n" % os.path.abspath(header))
        for n in names:
            f.write('  printf("%s %%llu\\n", (unsigned long long)(%s));\n' % (n, n))
        f.write("  return 0;\n}\n")
    subprocess.run(["gcc", "-std=c99", "-Wall", "-Wextra", "-Werror", "-o", exe, c_path],
                   check=True)
    out = subprocess.run([exe], check=True, capture_output=True, text=True).stdout
    got = {}
    for line in out.splitlines():
        name, val = line.split()
        got[name] = int(val)
    return got


def main():
    ap = argparse.ArgumentParser()
    ap.add_argument("--pkg", required=True)
    ap.add_argument("--header", required=True)
    ap.add_argument("--build", required=True)
    args = ap.parse_args()
    want = package_values(args.pkg)
    if len(want) < 150:
        print("regs header check: only %d values parsed from the package" % len(want))
        return 1
    got = header_values(args.header, sorted(want), args.build)
    bad = 0
    for name in sorted(want):
        if got.get(name) != want[name]:
            bad += 1
            print("regs header check: %s is %s in the header, %d in the package"
                  % (name, got.get(name), want[name]))
    if bad:
        return 1
    print("regs header check: %d values match" % len(want))
    return 0


if __name__ == "__main__":
    try:
        sys.exit(main())
    except (ValueError, subprocess.CalledProcessError, OSError) as exc:
        print("regs header check: %s" % exc)
        sys.exit(1)
