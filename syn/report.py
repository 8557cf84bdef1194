#!/usr/bin/env python3
"""Print the table of `make synth` from the flow's reports, per configuration and per unit:
cells, standard-cell area, macro area (um2), flops, macros, clock gates, and the worst setup
slack (ps) per clock at the slow corner before placement (and of the crossing paths the SDC bounds), the
number of paths between clocks outside those bounds, and the run's peak memory. Reads, for each
configuration C under SYNTH_DIR: reports/asap7/dnb_d2d/C/synth_stat.txt (Yosys stat with the
Liberty areas), logs/asap7/dnb_d2d/C/sta.log (syn/sta.tcl) and logs/asap7/dnb_d2d/C/time.log
(/usr/bin/time -v). Exits 1 when a report, a module's statistics, a clock, the crossing count
or the peak memory is missing, or a cell is left unmapped. Usage: report.py SYNTH_DIR CONFIG..."""
import re
import sys

CLOCKS = ["lclk", "aclk", "pclk", "sbclk", "crossing"]
MACRO = re.compile(r"^(fakeram|fakeregfile)")
FLOP = re.compile(r"^(DFF|SDF|ASYNC_DFF|DHL|DLL)")
CLOCK_GATE = re.compile(r"^ICG")
HEADER = re.compile(r"^\s+(\d+)\s+(\S+) (\S+)\s*$")
ITEM = re.compile(r"^\s+(\d+)\s+(\S+)\s{3}(\S+)\s*$")


def fail(msg):
    print("synth report: " + msg)
    sys.exit(1)


def read(path):
    try:
        with open(path) as f:
            return f.read()
    except OSError:
        fail("missing report " + path)


def parse_stat(text):
    """Per module: leaf cells by type (count, area) and submodule instance counts."""
    mods = {}
    cur = None
    mode = None
    for line in text.splitlines():
        m = re.match(r"^=== (.*) ===$", line)
        if m:
            name = m.group(1).lstrip("\\")
            cur = None if name == "design hierarchy" else mods.setdefault(name, ({}, {}))
            mode = None
            continue
        if cur is None:
            continue
        h = HEADER.match(line)
        if h:
            mode = h.group(3) if h.group(3) in ("cells", "submodules") else None
            continue
        i = ITEM.match(line)
        if i and mode:
            count = int(i.group(1))
            area = 0.0 if i.group(2) == "-" else float(i.group(2))
            name = i.group(3).lstrip("\\")
            if mode == "cells":
                cur[0][name] = (count, area)
            else:
                cur[1][name] = count
    if not mods:
        fail("no module statistics in synth_stat.txt")
    return mods


def totals(mods, name, memo):
    """cells, standard-cell area, macro area, flops, macros, clock gates of a module and its
    submodules."""
    if name in memo:
        return memo[name]
    if name not in mods:
        fail("module %s listed as a submodule but has no statistics" % name)
    cells, subs = mods[name]
    t = [0, 0.0, 0.0, 0, 0, 0]
    for ctype, (count, area) in cells.items():
        if ctype in mods:
            continue
        if ctype.startswith("$"):
            fail("unmapped cell type %s in %s" % (ctype, name))
        t[0] += count
        if MACRO.match(ctype):
            t[2] += area
            t[4] += count
        else:
            t[1] += area
        if FLOP.match(ctype):
            t[3] += count
        if CLOCK_GATE.match(ctype):
            t[5] += count
    for sub, n in subs.items():
        s = totals(mods, sub, memo)
        for k in range(6):
            t[k] += n * s[k]
    memo[name] = t
    return t


def kept_below(mods, name):
    """Rows for the modules kept below a unit, depth first: label and slack key are the
    instance path below the top (u_unit/u_sub/...), the front end's module name carrying it."""
    rows = []
    for sub in sorted(mods[name][1]):
        if "$dnb_d2d_top." not in sub or MACRO.match(sub):
            continue
        path = sub.split("$dnb_d2d_top.")[-1].replace(".", "/")
        # Generate blocks are part of an instance name, not a level of hierarchy.
        path = re.sub(r"/(g_[A-Za-z0-9_]+\[\d+\])/", r"/\1.", path)
        rows.append((path, sub, path))
        rows.extend(kept_below(mods, sub))
    return rows


def parse_sta(text):
    slack = {}
    seen = set()
    unbounded = None
    for line in text.splitlines():
        f = line.split()
        if f[:1] == ["UNBOUNDED"] and len(f) == 2:
            unbounded = int(f[1])
        if f[:1] == ["SLACK"] and len(f) == 4:
            slack[(f[1], f[2])] = float(f[3])
            seen.add(f[1])
        elif f[:1] == ["NOPATH"] and len(f) == 2:
            seen.add(f[1])
    for c in CLOCKS:
        if c not in seen:
            fail("no timing result for clock %s in sta.log" % c)
    if unbounded is None:
        fail("no count of unbounded clock crossings in sta.log")
    return slack, unbounded


def main():
    if len(sys.argv) < 3:
        fail("usage: report.py SYNTH_DIR CONFIG...")
    base = sys.argv[1]
    cols = "%-6s %-11s %8s %11s %10s %7s %6s %8s" + " %8s" * len(CLOCKS)
    print(cols % (("config", "unit", "cells", "stdcell_um2", "macro_um2", "flops", "macros",
                   "clkgates")
                  + tuple("wns_" + c[:5] for c in CLOCKS)))
    for cfg in sys.argv[2:]:
        rep = "%s/reports/asap7/dnb_d2d/%s" % (base, cfg)
        log = "%s/logs/asap7/dnb_d2d/%s" % (base, cfg)
        mods = parse_stat(read(rep + "/synth_stat.txt"))
        slack, unbounded = parse_sta(read(log + "/sta.log"))
        mem = re.search(r"Maximum resident set size \(kbytes\): (\d+)", read(log + "/time.log"))
        if not mem:
            fail("no peak memory in %s/time.log" % log)
        top = [m for m in mods if m == "dnb_d2d_top"]
        if not top:
            fail("no dnb_d2d_top in synth_stat.txt of " + cfg)
        memo = {}
        rows = [("whole", "dnb_d2d_top", "")]
        for sub in sorted(mods["dnb_d2d_top"][1]):
            inst = sub.split("$")[-1].split(".")[-1] if "$" in sub else sub
            rows.append((inst, sub, inst))
            rows.extend(kept_below(mods, sub))
        for label, mod, inst in rows:
            t = totals(mods, mod, memo)
            wns = []
            for c in CLOCKS:
                if inst:
                    v = slack.get((c, inst))
                else:
                    vals = [s for (k, _), s in slack.items() if k == c]
                    v = min(vals) if vals else None
                wns.append("-" if v is None else "%.0f" % v)
            print(cols % ((cfg, label, t[0], "%.0f" % t[1], "%.0f" % t[2], t[3], t[4], t[5])
                          + tuple(wns)))
        print("%-6s paths between clocks outside the SDC's crossing bounds: %d" % (cfg, unbounded))
        print("%-6s peak memory of the flow run: %.1f GB" % (cfg, int(mem.group(1)) / 1e6))


if __name__ == "__main__":
    main()
