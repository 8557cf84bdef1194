#!/usr/bin/env python3
"""Draw the planted-fault table dv/mutants/mutants.tsv (run once; later calls only add rows).

Lines: every line of the units' RTL (rtl/<unit>/*.sv for the units below; the packages,
interfaces and technology wrappers are declarations and tables, and are left out) that is
one statement on one line: it ends with ';' or 'begin', is not a comment, a declaration
(logic, localparam, parameter, input, output, typedef, function, module, import), an
elaboration check ('g_chk') or a message, occurs once in its file, and has a place where one
operator below applies. Class: control when the line names a state, valid, ready, enable,
count, pointer, full/empty, pending, timer, grant or busy signal (regular expression CONTROL);
otherwise datapath. Draw: the control and the datapath lines are each shuffled by
`shuf --random-source=<(yes SEED)` and the first HALF of each taken; the rows alternate.
Fault: the operators applicable to the line, in the order of OPERATORS; row i takes the
(i mod n)-th of its n; the first match in the line is replaced. Test: by file (TESTS).
With --add N: rows are appended, drawn the same way from lines not yet in the table, until N
drawn rows are present. A row leaves the table only when its line is gone or it does not
build; it is then kept as a comment "#left<TAB>reason<TAB>row" and its line is never drawn
again.
"""
import os
import re
import subprocess
import sys

SEED = 20261219
HALF = 15
UNITS = ["adapter", "phy", "ltsm", "sideband", "prot_tx", "prot_trk", "prot_rx", "regs",
         "top", "common"]
CONTROL = re.compile(r"(state|valid|ready|_en\b|_en_|\ben_|enable|cnt|count|ptr|full|empty|"
                     r"pending|timer|grant|busy)")
DECL = re.compile(r"^\s*(logic|wire|localparam|parameter|input|output|inout|typedef|function|"
                  r"endfunction|module|import|int|bit|genvar|`)\b")
# (name, pattern, replacement): applied to the first match only.
OPERATORS = [
    ("== -> !=", r"==", "!="),
    ("!= -> ==", r"!=", "=="),
    ("< -> <=", r"(?<=[^<\s]) < (?=[^<=])", " <= "),
    (">= -> >", r" >= ", " > "),
    ("&& -> ||", r"&&", "||"),
    ("|| -> &&", r"\|\|", "&&"),
    ("drop && term", r" && (!?[\w.\[\]']+)(?=[\s;)])", ""),
    ("1'b1 -> 1'b0", r"1'b1", "1'b0"),
    ("1'b0 -> 1'b1", r"1'b0", "1'b1"),
    ("+ -> -", r" \+ ", " - "),
    ("- -> +", r" - ", " + "),
    ("invert condition", r"\bif \((.*)\) begin", r"if (!(\1)) begin"),
    ("drop !", r"!(?=[\w(])", ""),
    ("& -> |", r"(?<=[\s(])&(?=[\s(])", "|"),
]
TESTS = [
    (r"rtl/common/dnb_async_fifo", "common_async_fifo", ""),
    (r"rtl/common/dnb_sync_fifo", "common_sync_fifo", ""),
    (r"rtl/common/dnb_skid_buffer", "common_skid_buffer", ""),
    (r"rtl/common/dnb_wrr_arbiter", "common_wrr_arbiter", ""),
    (r"rtl/common/dnb_credit_counter", "common_credit_counter", ""),
    (r"rtl/common/dnb_(reset|pulse|handshake)_sync", "common_sync_cells", ""),
    (r"rtl/common/", "prot_loopback_rfctl", ""),
    (r"rtl/adapter/dnb_crc", "adapter_crc", ""),
    (r"rtl/adapter/dnb_retry", "adapter_retry", ""),
    (r"rtl/adapter/", "adapter_loopback_rfctl", "rf68"),
    (r"rtl/(phy|sideband)/", "phy_pair_rfctl", "basic"),
    (r"rtl/ltsm/", "ltsm_rfctl", ""),
    (r"rtl/prot_", "prot_loopback_rfctl", ""),
    (r"rtl/regs/", "regs_map", ""),
    (r"rtl/top/", "top_e2e_rf", "writes"),
]
# Named faults, added to the table as they are.
# (file, old, new, name, test, label); the whole line is matched, indentation included.
NAMED = [
    ("rtl/prot_tx/dnb_prot_tx_axi.sv", "        aw_pend_q <= 1'b0;", "        aw_pend_q <= 1'b1;",
     "named fault: aw_pend_q never cleared", "prot_loopback_rfctl", ""),
]
HEADER = ("# Planted faults (deliberate test bugs, applied to a copy of the tree only).\n"
          "# Drawn by: dv/mutants/draw.py (seed {seed}, {half} control + {half} datapath lines:"
          " shuf --random-source=<(yes {seed})).\n"
          "# Columns: id, file, old (whole line), new, operator, class, test, runs label"
          " (empty: all runs).\n")


def code_part(line):
    return line.split("//", 1)[0]


def candidates(root):
    out = []
    for unit in UNITS:
        d = os.path.join(root, "rtl", unit)
        for name in sorted(os.listdir(d)):
            if not name.endswith(".sv"):
                continue
            path = f"rtl/{unit}/{name}"
            lines = open(os.path.join(root, path)).read().split("\n")
            for text in lines:
                code = code_part(text).rstrip()
                s = code.strip()
                if not s or not (s.endswith(";") or s.endswith("begin")):
                    continue
                if DECL.match(s) or "g_chk" in s or "$error" in s or "$display" in s:
                    continue
                if lines.count(text) != 1:
                    continue
                ops = [op for op in OPERATORS if re.search(op[1], code)]
                if ops:
                    out.append((path, text))
    return out


def mutate(text, row):
    code = code_part(text)
    ops = [op for op in OPERATORS if re.search(op[1], code)]
    name, pat, rep = ops[row % len(ops)]
    new_code = re.sub(pat, rep, code, count=1)
    return new_code + text[len(code):], name


def test_for(path):
    for pat, test, label in TESTS:
        if re.match(pat, path):
            return test, label
    raise SystemExit(f"draw: no test for {path}")


def shuffled(items, root):
    keys = "\n".join(f"{p}\t{t}" for p, t in items) + "\n"
    res = subprocess.run(["bash", "-c", f"shuf --random-source=<(yes {SEED})"], input=keys,
                         capture_output=True, text=True, check=True, cwd=root)
    return [tuple(l.split("\t", 1)) for l in res.stdout.split("\n") if l]


def main():
    root = os.path.abspath(os.path.join(os.path.dirname(__file__), "../.."))
    table = os.path.join(root, "dv/mutants/mutants.tsv")
    add = None
    if len(sys.argv) == 3 and sys.argv[1] == "--add":
        add = int(sys.argv[2])
    rows = []
    if os.path.exists(table):
        if add is None:
            raise SystemExit("draw: the table exists; only --add N may add rows to it")
        rows = [l.rstrip("\n").split("\t") for l in open(table) if l.strip()
                and not l.startswith("#")]
        # Rows that left the table stay as "#left<TAB>reason<TAB>row": never drawn again.
        left = [l.rstrip("\n").split("\t")[2:] for l in open(table) if l.startswith("#left\t")]
    else:
        left = []
    cands = candidates(root)
    ctrl = shuffled([c for c in cands if CONTROL.search(code_part(c[1]))], root)
    data = shuffled([c for c in cands if not CONTROL.search(code_part(c[1]))], root)
    taken = {(r[1], r[2]) for r in rows + left}
    order = []
    for i in range(max(len(ctrl), len(data))):
        for cls, lst in (("control", ctrl), ("datapath", data)):
            if i < len(lst):
                order.append((cls, lst[i]))
    want = 2 * HALF if add is None else add
    live = len([r for r in rows if not r[4].startswith("named fault")])
    next_id = 1 + max([int(r[0][1:]) for r in rows + left] + [0])
    new = []
    for cls, (path, text) in order:
        if live + len(new) >= want:
            break
        if (path, text) in taken:
            continue
        row = next_id + len(new)
        new_text, op = mutate(text, row)
        test, label = test_for(path)
        new.append([f"m{row:02d}", path, text, new_text, op, cls, test, label])
    if add is None:
        for path, old, new_text, what, test, label in NAMED:
            new.append([f"m{next_id + len(new):02d}", path, old, new_text, what, "control", test,
                        label])
    with open(table, "a" if rows else "w") as f:
        if not rows:
            f.write(HEADER.format(seed=SEED, half=HALF))
        for r in new:
            f.write("\t".join(r) + "\n")
    print(f"draw: {len(new)} row(s) added to {os.path.relpath(table, root)}")


if __name__ == "__main__":
    main()
