#!/usr/bin/env bash
# Equivalence proof of one row of mutants.tsv with eqy: the row's file as it is (gold) against
# the file with the row applied (gate), each read with the technology wrappers and the packages
# at the parameters listed for the row in equiv.tsv (id, top module, -G settings, reason), then
# sequential equivalence per partition (sby strategy, k-induction with Yices). The mutated net
# itself is left unmatched, so it is compared through the registers it feeds.
# Usage: dv/mutants/equiv.sh ID WORK_DIR. Exit status 0 only when eqy reports PASS.
set -u
here="$(cd "$(dirname "$0")" && pwd)"
root="$(cd "$here/../.." && pwd)"
id="$1"
work="$2/eqy_$id"
export TMPDIR=/tmp
command -v eqy >/dev/null 2>&1 || { echo "equiv: eqy is missing"; exit 1; }
row="$(awk -F'\t' -v id="$id" '$1 == id' "$here/mutants.tsv")"
eq="$(awk -F'\t' -v id="$id" '$1 == id' "$here/equiv.tsv")"
[ -n "$row" ] && [ -n "$eq" ] || { echo "equiv: $id not in mutants.tsv and equiv.tsv"; exit 1; }
rm -rf "$work"
mkdir -p "$work"
python3 - "$root" "$work" "$row" "$eq" <<'PY'
import re, sys
root, work, row, eq = sys.argv[1:5]
ident, path, old, new = row.split("\t")[:4]
_, top, params, nomatch = eq.split("\t")[:4]
src = open(f"{root}/{path}").read().split("\n")
if src.count(old) != 1:
    sys.exit("equiv: the row's line is not in the tree exactly once")
open(f"{work}/gold.sv", "w").write("\n".join(src))
src[src.index(old)] = new
open(f"{work}/gate.sv", "w").write("\n".join(src))
tech = " ".join(f"{root}/rtl/tech/{f}" for f in
                ["dnb_tech_pkg.sv", "dnb_tech_reg_en.sv", "dnb_tech_ram_2p_2clk.sv",
                 "dnb_tech_ram_2p.sv"])
gs = " ".join(f"-G {p}" for p in params.split())
def side(name):
    return (f"[{name}]\nread_slang -D FORMAL -U SYNTHESIS {tech} {name}.sv --top {top} {gs}\n"
            f"prep -top {top}\nmemory_map\nflatten\n\n")
nm = "".join(f"gold-nomatch {n}\ngate-nomatch {n}\n" for n in nomatch.split())
open(f"{work}/{ident}.eqy", "w").write(
    side("gold") + side("gate") + f"[match *]\n{nm}\n"
    "[strategy sby]\nuse sby\ndepth 5\nengine smtbmc yices\n")
PY
[ $? -eq 0 ] || exit 1
(cd "$work" && timeout 600 eqy -f "$id.eqy") >"$work.log" 2>&1
grep -q "DONE (PASS" "$work.log"
