#!/usr/bin/env python3
"""Generate the synthesis top of one unit for the unit-by-unit layout (make pnr): a module
dnb_<unit>_syn_top with flat ports that instantiates the unit's interfaces inside (the slang
front end takes interfaces neither on a top module nor on a black box) and the unit itself.

Each interface port of the unit becomes one flat port per signal of its modport, named
<port>_<signal>, in the modport's direction, typed as the interface declares the signal (the
interface's parameters and localparams become localparams of the top, prefixed with the port
name in upper case, so two interfaces never clash). The unit's plain ports are copied as they
are (a default value dropped). The unit and its interfaces take the top's CFG; an interface
with its own value parameters (AXI, stream, APB) takes the values the unit's table entry below
gives, the ones dnb_d2d_top gives it. The instance keeps dnb_d2d_top's instance name, so the
SDC's crossing patterns match the same cells.

Usage: gen_syn_top.py UNIT... (or --all): rewrites rtl/<dir>/dnb_<unit>_syn_top.sv, then
formats it with verible-verilog-format (the project's flags). --check compares instead and
fails on a difference."""
import os
import re
import subprocess
import sys
import tempfile

ROOT = os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(__file__))))

AXI_S = {"ID_BITS": "CFG.AXI_ID_BITS", "ADDR_BITS": "CFG.AXI_ADDR_BITS",
         "DATA_BITS": "CFG.AXI_DATA_BITS"}
AXI_M = {"ID_BITS": "dnb_cfg_pkg::tag_bits(CFG)", "ADDR_BITS": "CFG.AXI_ADDR_BITS",
         "DATA_BITS": "CFG.AXI_DATA_BITS"}
AXIS = {"DATA_BITS": "CFG.STREAM_DATA_BITS", "DEST_BITS": "CFG.STREAM_DEST_BITS",
        "USER_BITS": "CFG.STREAM_USER_BITS"}

# unit name: (folder, module, instance, {interface port: value parameters}, function line)
UNITS = {
    "ltsm": ("ltsm", "dnb_ltsm", "u_ltsm", {}, "link training state machine"),
    "regs": ("regs", "dnb_regs", "u_regs", {"apb": {"ADDR_BITS": "12"}},
             "register block"),
    "sb_ctrl": ("sideband", "dnb_sb_ctrl", "u_sb_ctrl", {}, "sideband controller"),
    "prot_tracker": ("prot_trk", "dnb_prot_tracker", "u_tracker", {}, "request tracker"),
    "prot_tx": ("prot_tx", "dnb_prot_tx", "u_prot_tx",
                {"s_axi": AXI_S, "m_axi": AXI_M, "s_axis": AXIS}, "protocol TX bridge"),
    "prot_rx": ("prot_rx", "dnb_prot_rx", "u_prot_rx",
                {"s_axi": AXI_S, "m_axi": AXI_M, "m_axis": AXIS}, "protocol RX bridge"),
    "phy": ("phy", "dnb_phy", "u_phy", {}, "logical PHY"),
    "adapter": ("adapter", "dnb_adapter", "u_adapter", {}, "die-to-die adapter"),
}


def strip_comments(text):
    return re.sub(r"//[^\n]*", "", text)


def split_top(text):
    """Split on commas outside brackets, braces and parentheses."""
    items, depth, cur = [], 0, ""
    for ch in text:
        if ch in "([{":
            depth += 1
        elif ch in ")]}":
            depth -= 1
        if ch == "," and depth == 0:
            items.append(cur.strip())
            cur = ""
        else:
            cur += ch
    if cur.strip():
        items.append(cur.strip())
    return items


def parse_interface(name):
    path = os.path.join(ROOT, "rtl", "if", name + ".sv")
    text = strip_comments(open(path).read())
    m = re.search(r"interface\s+%s\s*(#\s*\((.*?)\))?\s*;(.*)endinterface" % name, text, re.S)
    if not m:
        sys.exit("gen_syn_top: no interface %s in %s" % (name, path))
    params = []
    for p in split_top(m.group(2) or ""):
        pm = re.match(r"parameter\s+(.*?)\s+(\w+)\s*=\s*(.*)$", p, re.S)
        if not pm:
            sys.exit("gen_syn_top: parameter not understood in %s: %s" % (name, p))
        params.append((pm.group(1), pm.group(2), pm.group(3).strip()))
    body = m.group(3)
    localparams, signals, modports = [], {}, {}
    for mp in re.finditer(r"modport\s+(\w+)\s*\((.*?)\)\s*;", body, re.S):
        dirs, cur = {}, None
        for item in split_top(mp.group(2)):
            words = item.split()
            if words[0] in ("input", "output"):
                cur = words[0]
                words = words[1:]
            if len(words) != 1 or cur is None:
                sys.exit("gen_syn_top: modport item not understood in %s: %s" % (name, item))
            dirs[words[0]] = cur
        modports[mp.group(1)] = dirs
    body = re.sub(r"modport\s+\w+\s*\(.*?\)\s*;", "", body, flags=re.S)
    for stmt in body.split(";"):
        stmt = " ".join(stmt.split())
        if not stmt:
            continue
        lm = re.match(r"localparam\s+(.*?)\s+(\w+)\s*=\s*(.*)$", stmt)
        if lm:
            localparams.append((lm.group(1), lm.group(2), lm.group(3)))
            continue
        sm = re.match(r"(logic|\w+::\w+)\s*((?:\[[^\]]*\]\s*)*)(\w+)$", stmt)
        if not sm:
            sys.exit("gen_syn_top: declaration not understood in %s: %s" % (name, stmt))
        signals[sm.group(3)] = (sm.group(1), sm.group(2).replace(" ", ""))
    return params, localparams, signals, modports


def parse_unit(folder, module):
    path = os.path.join(ROOT, "rtl", folder, module + ".sv")
    text = strip_comments(open(path).read())
    m = re.search(r"module\s+%s\s*#\s*\((.*?)\)\s*\((.*?)\)\s*;" % module, text, re.S)
    if not m:
        sys.exit("gen_syn_top: no module header %s in %s" % (module, path))
    ports = []
    for item in split_top(m.group(2)):
        item = " ".join(item.split())
        im = re.match(r"(dnb_\w+_if)\.(\w+)\s+(\w+)$", item)
        if im:
            ports.append(("if", im.group(1), im.group(2), im.group(3)))
            continue
        pm = re.match(r"(input|output)\s+(.*?)\s*(\w+)(\s*=.*)?$", item)
        if not pm:
            sys.exit("gen_syn_top: port not understood in %s: %s" % (module, item))
        ports.append(("plain", pm.group(1), pm.group(2), pm.group(3)))
    return ports


def rename(expr, names, prefix):
    for n in names:
        expr = re.sub(r"(?<![\w.:])%s\b" % n, prefix + n, expr)
    return expr


def generate(unit):
    folder, module, inst, values, what = UNITS[unit]
    top = module + "_syn_top"
    ports = parse_unit(folder, module)
    lparams, decls, body_if, body_assign, conns = [], [], [], [], []
    for p in ports:
        if p[0] == "plain":
            _, direction, ptype, name = p
            decls.append("    %s %s %s," % (direction, ptype, name))
            conns.append("      .%s(%s)," % (name, name))
            continue
        _, ifname, modport, pname = p
        params, localparams, signals, modports = parse_interface(ifname)
        if modport not in modports:
            sys.exit("gen_syn_top: no modport %s in %s" % (modport, ifname))
        prefix = pname.upper() + "_"
        names = [n for _, n, _ in params if n != "CFG"] + [n for _, n, _ in localparams]
        overrides = []
        for ptype, n, default in params:
            if n == "CFG":
                overrides.append(".CFG(CFG)")
                continue
            val = values.get(pname, {}).get(n)
            if val is None:
                sys.exit("gen_syn_top: no value for %s.%s of unit %s" % (pname, n, unit))
            lparams.append("    localparam %s %s%s = %s," % (ptype, prefix, n, val))
            overrides.append(".%s(%s%s)" % (n, prefix, n))
        for ptype, n, val in localparams:
            lparams.append("    localparam %s %s%s = %s," % (ptype, prefix, n,
                                                          rename(val, names, prefix)))
        decls.append("    // %s: %s.%s" % (pname, ifname, modport))
        for sig, direction in modports[modport].items():
            stype, dims = signals[sig]
            flat = "%s_%s" % (pname, sig)
            decls.append("    %s %s %s %s," % (direction, stype, rename(dims, names, prefix),
                                              flat))
            if direction == "output":
                body_assign.append("  assign %s = %s.%s;" % (flat, pname, sig))
            else:
                body_assign.append("  assign %s.%s = %s;" % (pname, sig, flat))
        body_if.append("  %s #(%s) %s ();" % (ifname, ", ".join(overrides), pname))
        conns.append("      .%s(%s)," % (pname, pname))
    decls[-1] = decls[-1].rstrip(",")
    conns[-1] = conns[-1].rstrip(",")
    # Keep the localparams that a port width or a kept localparam uses (the value parameters
    # of an interface are always kept: its instance takes them).
    used = "\n".join(decls)
    kept = []
    for lp in reversed(lparams):
        name = lp.split("=")[0].split()[-1]
        if re.search(r"\b%s\b" % name, used) or name in [o.split("(")[1].rstrip(")")
                                                        for o in sum(
                                                            [re.findall(r"\.\w+\(\w+\)", b)
                                                             for b in body_if], [])]:
            kept.insert(0, lp)
            used += "\n" + lp
    lparams = kept
    lparams[-1:] = [lparams[-1].rstrip(",")] if lparams else []
    head = [
        "// %s: synthesis top of the %s (%s)," % (top, what, module),
        "// for its layout alone (make pnr PNR_UNITS=%s)." % unit,
        "// Generated by syn/pnr/gen_syn_top.py from the unit's header and its interfaces: do",
        "// not edit. Flat ports, one per signal of each interface port's modport, named",
        "// <port>_<signal>; no logic besides the unit: latency and handshakes are the unit's.",
        "module %s #(" % top,
        "    parameter string CONFIG = \"RFCTL\",",
        "    parameter dnb_cfg_pkg::dnb_cfg_t CFG = dnb_cfg_pkg::cfg_by_name(CONFIG)%s" % (
            "," if lparams else ""),
    ] + lparams + [") ("] + decls + [");", ""] + body_if + [""] + body_assign + [
        "",
        "  %s #(" % module,
        "      .CFG(CFG)",
        "  ) %s (" % inst,
    ] + conns + ["  );", "", "endmodule", ""]
    return os.path.join(ROOT, "rtl", folder, top + ".sv"), "\n".join(head)


def formatted(text):
    with tempfile.NamedTemporaryFile("w", suffix=".sv", delete=False) as f:
        f.write(text)
        tmp = f.name
    try:
        subprocess.run(["verible-verilog-format", "--inplace", "--column_limit=100",
                        "--indentation_spaces=2", tmp], check=True)
        return open(tmp).read()
    finally:
        os.unlink(tmp)


def main():
    args = sys.argv[1:]
    check = "--check" in args
    units = [a for a in args if not a.startswith("--")]
    if "--all" in args:
        units = [u for u in UNITS]
    if not units:
        sys.exit(__doc__)
    bad = 0
    for u in units:
        if u not in UNITS:
            sys.exit("gen_syn_top: unknown unit %s (one of %s)" % (u, " ".join(UNITS)))
        path, text = generate(u)
        text = formatted(text)
        if check:
            old = open(path).read() if os.path.exists(path) else ""
            if old != text:
                print("gen_syn_top: %s is not up to date" % os.path.relpath(path, ROOT))
                bad = 1
        else:
            with open(path, "w") as f:
                f.write(text)
            print("gen_syn_top: wrote %s" % os.path.relpath(path, ROOT))
    sys.exit(bad)


if __name__ == "__main__":
    main()
