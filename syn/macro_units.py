#!/usr/bin/env python3
"""Bottom-up synthesis of the macro-cell top (make synth, dv/mk/syn.mk).

The top is synthesized with its large units as black boxes (the flow's SYNTH_BLACKBOXES); each
of those units is synthesized once on its own, with the parameters its instances have in the
top, and the netlists are joined into one netlist of the whole block for the flow's database
and the timing report.

  macro_units.py params RTLIL WORKDIR OUTDIR UNIT...
      From the top's front-end result (the flow's 1_1_yosys_canonicalize.rtlil, black boxes in
      it; source paths in it are relative to the flow's work folder WORKDIR), for each UNIT:
      its instances, and the values of the parameters that its module header declares (the
      same at every instance, or the step fails). Writes OUTDIR/UNIT.params
      ("NAME VALUE ..." for the flow's VERILOG_TOP_PARAMS) and OUTDIR/instances.txt
      ("UNIT INSTANCE" per line).
  macro_units.py link [--abstract UNIT]... TOPNET OUTNET PARAMDIR UNITNET...
      Joins the top's netlist (black-box instances with their parameters) and one netlist per
      unit into OUTNET. Checks that every black-box instance's header parameters are the ones
      its unit was synthesized with, drops the parameter lists (a gate netlist has none), and
      checks that no module is defined twice and that every black box has a netlist. A unit
      given with --abstract has no netlist: its instances stay cells of that name, for the
      unit's timing model and LEF abstract.
  macro_units.py lef RTLIL UNIT OUT
      A LEF abstract of the black box UNIT for the flow's database: a block with one pin per
      port bit (names and widths from the black-box module in RTLIL), so that an instance
      timed by a Liberty timing model of the unit (syn/vtm_etm.tcl) has a master. The block's
      size and pin shapes are placeholders: the database is used for timing, not placement.
Exits non-zero with a message on any mismatch or unparsed input.
"""
import os
import re
import sys


def fail(msg):
    print(f"macro_units: {msg}", file=sys.stderr)
    sys.exit(1)


def read_text(path):
    """Contents of a text file; a file that cannot be read stops the step."""
    try:
        with open(path, encoding="utf-8") as f:
            return f.read()
    except OSError as e:
        fail(f"cannot read {path}: {e}")


def rtlil_value(text):
    """RTLIL constant: decimal integer, or WIDTH'BITS (binary, no x/z)."""
    text = text.strip()
    if re.fullmatch(r"-?\d+", text):
        return int(text)
    m = re.fullmatch(r"(\d+)'([01]+)", text)
    if m:
        return int(m.group(2), 2)
    fail(f"unparsed RTLIL parameter value '{text}'")


def verilog_value(text):
    """Verilog literal as written by write_verilog: 32'd16, 2'h3, 32'b0101, 16, -1."""
    text = text.strip()
    if re.fullmatch(r"-?\d+", text):
        return int(text)
    m = re.fullmatch(r"(\d+)'s?([bdh])([0-9a-fA-F_]+)", text)
    if m:
        base = {"b": 2, "d": 10, "h": 16}[m.group(2)]
        return int(m.group(3).replace("_", ""), base)
    fail(f"unparsed Verilog parameter value '{text}'")


def header_params(src_file, module):
    """Names of the parameters declared in the module header of src_file."""
    text = re.sub(r"//[^\n]*", "", read_text(src_file))
    m = re.search(r"\bmodule\s+" + re.escape(module) + r"\b(.*?)\)\s*;", text, re.S)
    if not m:
        fail(f"no module header of {module} in {src_file}")
    names = re.findall(r"\bparameter\b[^=,;()]*?\b([A-Za-z_]\w*)\s*=", m.group(1))
    return names


def cmd_params(rtlil, workdir, outdir, units):
    lines = read_text(rtlil).splitlines()
    src = {}
    cells = {u: [] for u in units}
    # The source attribute of a module stands in the attribute lines just above it.
    attr_src = None
    i = 0
    while i < len(lines):
        line = lines[i].strip()
        if line.startswith("attribute "):
            m = re.match(r'attribute \\src "([^":]+)', line)
            if m:
                attr_src = m.group(1)
            i += 1
            continue
        m = re.match(r"module \\(\S+)$", line)
        if m and m.group(1) in cells and attr_src:
            src[m.group(1)] = attr_src
        attr_src = None
        m = re.match(r"cell \\(\S+) (\S+)$", line)
        if m and m.group(1) in cells:
            params = {}
            j = i + 1
            while j < len(lines) and lines[j].strip().startswith("parameter "):
                pm = re.match(r"parameter \\(\S+) (.+)$", lines[j].strip())
                if not pm:
                    fail(f"unparsed line {j + 1} of {rtlil}: {lines[j].strip()}")
                params[pm.group(1)] = rtlil_value(pm.group(2))
                j += 1
            cells[m.group(1)].append((m.group(2), params))
            i = j
            continue
        i += 1
    os.makedirs(outdir, exist_ok=True)
    with open(os.path.join(outdir, "instances.txt"), "w", encoding="utf-8") as inst_f:
        for u in units:
            if not cells[u]:
                fail(f"{u}: no instance in {rtlil}")
            if u not in src:
                fail(f"{u}: no black-box module with a source attribute in {rtlil}")
            names = header_params(os.path.join(workdir, src[u]), u)
            first_name, first = cells[u][0]
            for name, params in cells[u][1:]:
                for p in names:
                    if params.get(p) != first.get(p):
                        fail(f"{u}: parameter {p} is {params.get(p)} at {name} but "
                             f"{first.get(p)} at {first_name}")
            missing = [p for p in names if p not in first]
            if missing:
                fail(f"{u}: header parameters {missing} not on instance {first_name}")
            with open(os.path.join(outdir, u + ".params"), "w", encoding="utf-8") as f:
                f.write(" ".join(f"{p} {first[p]}" for p in names) + "\n")
            for name, _ in cells[u]:
                inst_f.write(f"{u} {name.lstrip(chr(92))}\n")
            print(f"macro_units: {u}: {len(cells[u])} instance(s), parameters "
                  + (", ".join(f"{p}={first[p]}" for p in names) or "none"))


def blackbox_ports(rtlil, unit):
    """Ports of the black-box module UNIT in RTLIL: [(name, direction, width)] in port order."""
    lines = read_text(rtlil).splitlines()
    ports = []
    inside = False
    for line in lines:
        line = line.strip()
        if line == f"module \\{unit}":
            inside = True
            continue
        if inside and line == "end":
            break
        if inside and line.startswith("wire "):
            m = re.match(r"wire (?:width (\d+) )?(input|output|inout) (\d+) \\(\S+)$", line)
            if not m:
                fail(f"unparsed port of {unit} in {rtlil}: {line}")
            ports.append((int(m.group(3)), m.group(4), m.group(2), int(m.group(1) or 1)))
    if not ports:
        fail(f"no black-box module {unit} with ports in {rtlil}")
    return [(n, d, w) for _, n, d, w in sorted(ports)]


def cmd_lef(rtlil, unit, out):
    ports = blackbox_ports(rtlil, unit)
    lines = ["VERSION 5.8 ;", 'BUSBITCHARS "[]" ;', 'DIVIDERCHAR "/" ;', "",
             f"MACRO {unit}", "  CLASS BLOCK ;", "  ORIGIN 0 0 ;", f"  FOREIGN {unit} 0 0 ;",
             "  SIZE 100 BY 100 ;", "  SYMMETRY X Y ;"]
    k = 0
    for name, direction, width in ports:
        bits = [name] if width == 1 else [f"{name}[{b}]" for b in range(width)]
        for bit in bits:
            x = (k % 400) * 0.2
            y = (k // 400) * 0.2
            k += 1
            lines += [f"  PIN {bit}", f"    DIRECTION {direction.upper()} ;",
                      "    USE CLOCK ;" if name == "clk_i" else "    USE SIGNAL ;",
                      "    PORT", "      LAYER M4 ;",
                      f"        RECT {x:.3f} {y:.3f} {x + 0.05:.3f} {y + 0.05:.3f} ;",
                      "    END", f"  END {bit}"]
    lines += [f"END {unit}", "", "END LIBRARY", ""]
    with open(out, "w", encoding="utf-8") as f:
        f.write("\n".join(lines))
    print(f"macro_units: wrote {out}: {unit}, {len(ports)} ports, {k} pins")


MODULE_RE = re.compile(r"^module\s+(\\\S+|[A-Za-z_$][\w$]*)\s*\(", re.M)


def cmd_link(topnet, outnet, paramdir, unitnets, abstract=()):
    insts = [l.split(None, 1) for l in
             read_text(os.path.join(paramdir, "instances.txt")).splitlines() if l.strip()]
    units = sorted({u for u, _ in insts})
    expect = {}
    for u in units:
        words = read_text(os.path.join(paramdir, u + ".params")).split()
        if len(words) % 2:
            fail(f"{u}.params: odd word count")
        expect[u] = {words[k]: int(words[k + 1]) for k in range(0, len(words), 2)}
    top = read_text(topnet)
    # Black-box instances: "  UNIT #(\n    .P(v),\n ... ) NAME (" -> "  UNIT NAME ("
    inst_re = re.compile(r"^(\s*)(" + "|".join(re.escape(u) for u in units)
                         + r")\s+#\((.*?)\)\s*(\\\S+|[A-Za-z_]\w*)\s*\(", re.M | re.S)
    seen = {u: 0 for u in units}

    def strip(m):
        unit = m.group(2)
        given = {}
        for pm in re.finditer(r"\.(\w+)\(([^()]*)\)", m.group(3)):
            given[pm.group(1)] = verilog_value(pm.group(2))
        for p, v in expect[unit].items():
            if given.get(p) != v:
                fail(f"{unit} instance {m.group(4)}: parameter {p} is {given.get(p)} in the top's "
                     f"netlist, the unit was synthesized with {v}")
        seen[unit] += 1
        return f"{m.group(1)}{unit} {m.group(4)} ("

    top = inst_re.sub(strip, top)
    for u in units:
        want = sum(1 for x, _ in insts if x == u)
        if seen[u] != want:
            fail(f"{u}: {seen[u]} parameterised instance(s) in {topnet}, {want} in the list")
    if re.search(r"^\s*(" + "|".join(re.escape(u) for u in units) + r")\s+#\(", top, re.M):
        fail(f"a black-box instance with parameters is left in {topnet}")
    parts = [top]
    defined = {}
    for name in MODULE_RE.findall(top):
        defined[name] = topnet
    for net in unitnets:
        text = read_text(net)
        for name in MODULE_RE.findall(text):
            if name in defined:
                fail(f"module {name} is defined in {defined[name]} and in {net}")
            defined[name] = net
        parts.append(text)
    for u in units:
        if u in abstract:
            if u in defined:
                fail(f"the abstract unit {u} is defined in {defined[u]}")
        elif u not in defined or defined[u] == topnet:
            fail(f"no netlist defines the black box {u}")
    with open(outnet, "w", encoding="utf-8") as f:
        f.write("\n".join(parts))
    print(f"macro_units: wrote {outnet}: {len(defined)} modules, "
          + ", ".join(f"{u} x{seen[u]}" for u in units))


def main(argv):
    if len(argv) >= 5 and argv[1] == "params":
        cmd_params(argv[2], argv[3], argv[4], argv[5:])
    elif len(argv) == 5 and argv[1] == "lef":
        cmd_lef(argv[2], argv[3], argv[4])
    elif len(argv) >= 5 and argv[1] == "link":
        args = argv[2:]
        abstract = []
        while len(args) >= 2 and args[0] == "--abstract":
            abstract.append(args[1])
            args = args[2:]
        if len(args) < 3:
            fail(__doc__)
        cmd_link(args[0], args[1], args[2], args[3:], abstract)
    else:
        fail(__doc__)


if __name__ == "__main__":
    main(sys.argv)
