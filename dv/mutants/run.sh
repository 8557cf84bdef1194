#!/usr/bin/env bash
# make mutants: apply each row of dv/mutants/mutants.tsv (a deliberate test bug) to its own copy
# of the tree, build and run the row's test there, and print one line per row and a count line
# "N killed, N survived, N equivalent, N no build, N waived, N gone, N undecided".
# KILLED: the row's test fails on the mutated copy (an assertion, a scoreboard or the bench's
#   cycle watchdog: a FAIL verdict of dv/bin/run_test.sh that is not a time-out) while the
#   same test passes on the unmutated tree (its baseline, run here as well).
# NO BUILD: the mutated copy does not build (not a kill; the row leaves the table).
# SURVIVED: the test passes. SURVIVED/TIMEOUT: the wall-clock limit (MUTANT_TIMEOUT seconds,
#   default 1500) or the run's own time-out ended it (not a kill).
# GONE: the old line is not in the tree exactly once (the row leaves; draw.py --add refills).
# EQUIVALENT: a survivor listed in equiv.tsv that eqy proves equivalent (equiv.sh).
# WAIVED: listed in waivers.tsv (id, reason). KNOWN: a survivor listed in known.tsv (id,
#   reason), a known issue. UNDECIDED: the baseline failed, or no verdict.
# A row that survives its own test is also run against the tests listed for it in extra.tsv
#   (id, test, label, reason: a test added for the survivor, or one that exercises the line
#   where the table's test does not); KILLED then names that test.
# MUTANT_REUSE=1 takes a job's verdict from its log of an earlier run in the same folder
#   instead of running it again (to finish an interrupted run).
# Exit status 1 when a row is SURVIVED, NO BUILD or UNDECIDED and not listed, when a listed
# known survivor is killed (the list is stale), or when fewer than 30 rows are present.
# Parallel: the baselines first, then the rows, MUTANT_JOBS at a time (default nproc / 2),
# VERILATOR_JOBS build threads each (default 2). Copies and logs: $BUILD_DIR (default
# build/mutants). MUTANT_ROWS="m01 m07" runs only those rows.
set -u
here="$(cd "$(dirname "$0")" && pwd)"
root="$(cd "$here/../.." && pwd)"
export MUTANT_OUT="${BUILD_DIR:-$root/build/mutants}"
export MUTANT_ROOT="$root"
export MUTANT_JOBS="${MUTANT_JOBS:-$(($(nproc) / 2))}"
export VERILATOR_JOBS="${VERILATOR_JOBS:-2}"
export MUTANT_TIMEOUT="${MUTANT_TIMEOUT:-1500}"
export TMPDIR=/tmp
# Compiler cache: a row's build differs from its baseline's in the mutated module only, so
# the test bench's C++ (most of a build) comes from the cache. Paths below the output folder
# are hashed relative to it, so every copy hits the same entries.
export OBJCACHE=ccache
export CCACHE_DIR="$MUTANT_OUT/ccache"
export CCACHE_BASEDIR="$MUTANT_OUT"
for tool in rsync python3 verilator timeout ccache; do
  command -v "$tool" >/dev/null 2>&1 ||
    { echo "mutants: required tool '$tool' is missing"; exit 1; }
done
exec python3 - "$here" <<'PY'
import os, re, shutil, subprocess, sys
from concurrent.futures import ThreadPoolExecutor

here = sys.argv[1]
root, out = os.environ["MUTANT_ROOT"], os.environ["MUTANT_OUT"]
limit = int(os.environ["MUTANT_TIMEOUT"])
jobs = max(1, int(os.environ["MUTANT_JOBS"]))
only = os.environ.get("MUTANT_ROWS", "").split()
MIN_ROWS = 30


def table(name):
    path = os.path.join(here, name)
    if not os.path.exists(path):
        return []
    return [l.rstrip("\n").split("\t") for l in open(path) if l.strip() and l[0] != "#"]


rows = table("mutants.tsv")
if not rows:
    sys.exit("mutants: the table has no rows")
waived = {r[0]: r[1] for r in table("waivers.tsv")}
known = {r[0]: r[1] for r in table("known.tsv")}
extra = {}
for r in table("extra.tsv"):
    extra.setdefault(r[0], []).append((r[1], r[2]))
equiv = {r[0]: r[4] if len(r) > 4 else "" for r in table("equiv.tsv")}
reuse = os.environ.get("MUTANT_REUSE") == "1"
if len(waived) > 2:
    sys.exit("mutants: more than two waivers")
os.makedirs(out, exist_ok=True)


def copy_tree(dest):
    shutil.rmtree(dest, ignore_errors=True)
    os.makedirs(dest)
    subprocess.run(["rsync", "-a", "--exclude", "/build", "--exclude", "/.git", root + "/",
                    dest + "/"], check=True)


def classify(text, rc):
    fails = [l for l in text.split("\n") if l.startswith(("FAIL", "XPASS"))]
    if "MUTANT TIMEOUT" in text:
        return "TIMEOUT"
    if "build error" in text:
        return "NOBUILD"
    if rc == 0:
        return "PASS"
    if fails and all(" rc=124 " in l for l in fails):
        return "TIMEOUT"
    return "FAIL" if fails else "ERROR"


def run_test(dest, test, label, log):
    env = dict(os.environ, RUNS_ONLY=label, RUN_ID=str(os.getpid()))
    with open(log, "w") as f:
        try:
            rc = subprocess.run(["dv/bin/run_test.sh", test, dest + "/build/tests"], cwd=dest,
                                env=env, stdout=f, stderr=subprocess.STDOUT,
                                timeout=limit).returncode
        except subprocess.TimeoutExpired:
            f.write("MUTANT TIMEOUT\n")
            return "TIMEOUT"
    return classify(open(log).read(), rc)


def old_verdict(log):
    # A finished log of an earlier run: its verdict lines decide, as run_test.sh's exit did.
    if not os.path.exists(log):
        return None
    text = open(log).read()
    lines = [l for l in text.split("\n") if l.startswith(("PASS", "FAIL", "XFAIL", "XPASS"))]
    if not lines and "MUTANT TIMEOUT" not in text and "build error" not in text:
        return None
    bad = any(l.startswith(("FAIL", "XPASS")) for l in lines)
    return classify(text, 1 if bad else 0)


def job(j):
    kind, ident, test, label = j[:4]
    dest = os.path.join(out, ident)
    if reuse and old_verdict(dest + ".log"):
        return ident, old_verdict(dest + ".log")
    copy_tree(dest)
    if kind == "row":
        path, old, new = j[4:7]
        lines = open(os.path.join(dest, path)).read().split("\n")
        if lines.count(old) != 1:
            shutil.rmtree(dest, ignore_errors=True)
            return ident, "GONE"
        lines[lines.index(old)] = new
        open(os.path.join(dest, path), "w").write("\n".join(lines))
    v = run_test(dest, test, label, os.path.join(out, ident + ".log"))
    shutil.rmtree(dest, ignore_errors=True)
    return ident, v


def base_id(test, label):
    return f"base_{test}_{label or 'all'}"


sel = [r for r in rows if not only or r[0] in only]
bases = sorted({(r[6], r[7] if len(r) > 7 else "") for r in sel})
work = [("base", f"base_{t}_{l or 'all'}", t, l) for t, l in bases]
work += [("row", r[0], r[6], r[7] if len(r) > 7 else "", r[1], r[2], r[3]) for r in sel]
print(f"mutants: {len(sel)} rows, {len(bases)} baselines, {jobs} at a time", flush=True)
verdicts = {}
for phase in ("base", "row"):
    with ThreadPoolExecutor(jobs) as ex:
        verdicts.update(ex.map(job, [w for w in work if w[0] == phase]))
# Survivors of their own test: the tests of extra.tsv, with their baselines.
later = [(r, t, l) for r in sel if verdicts.get(r[0]) in ("PASS", "TIMEOUT")
         for t, l in extra.get(r[0], [])]
xbases = sorted({(t, l) for _, t, l in later} - set(bases))
with ThreadPoolExecutor(jobs) as ex:
    verdicts.update(ex.map(job, [("base", base_id(t, l), t, l) for t, l in xbases]))
with ThreadPoolExecutor(jobs) as ex:
    verdicts.update(ex.map(job, [("row", f"{r[0]}_x_{t}_{l or 'all'}", t, l, r[1], r[2], r[3])
                                 for r, t, l in later]))

# Survivors listed in equiv.tsv: an eqy equivalence proof (equiv.sh) decides.
proved = set()
for r in sel:
    if r[0] in equiv and verdicts.get(r[0]) in ("PASS", "TIMEOUT"):
        if subprocess.run([os.path.join(here, "equiv.sh"), r[0], out]).returncode == 0:
            proved.add(r[0])
counts = dict.fromkeys(["killed", "survived", "equivalent", "no build", "waived", "gone",
                        "undecided"], 0)
bad = 0
for r in sel:
    ident, path, op, test = r[0], r[1], r[4], r[6]
    label = r[7] if len(r) > 7 else ""
    where = test + (f"/{label}" if label else "")
    v, base = verdicts.get(ident), verdicts.get(f"base_{test}_{label or 'all'}")
    note = ""
    if v == "GONE":
        verdict, key = "GONE", "gone"
    elif v == "NOBUILD":
        verdict, key = "NO BUILD", "no build"
    elif base != "PASS":
        verdict, key = f"UNDECIDED (baseline {base})", "undecided"
    elif v == "FAIL" or any(verdicts.get(f"{ident}_x_{t}_{l or 'all'}") == "FAIL" and
                            verdicts.get(base_id(t, l)) == "PASS" for t, l in extra.get(ident, [])):
        verdict, key = "KILLED", "killed"
        if v != "FAIL":
            killers = [t + (f"/{l}" if l else "") for t, l in extra.get(ident, [])
                       if verdicts.get(f"{ident}_x_{t}_{l or 'all'}") == "FAIL"]
            note = f" (survived {where}; killed by {', '.join(killers)})"
        if ident in known:
            note, bad = note + " (listed in known.tsv: stale)", bad + 1
    elif ident in proved:
        verdict, key, note = "EQUIVALENT", "equivalent", f" (eqy: {equiv[ident]})"
    elif ident in waived:
        verdict, key, note = "WAIVED", "waived", f" ({waived[ident]})"
    elif v in ("PASS", "TIMEOUT"):
        verdict, key = "SURVIVED" + ("/TIMEOUT" if v == "TIMEOUT" else ""), "survived"
        if ident in known:
            note = f" (known issue: {known[ident]})"
        else:
            bad += 1
    else:
        verdict, key = f"UNDECIDED ({v})", "undecided"
    counts[key] += 1
    if key in ("no build", "undecided"):
        bad += 1
    print(f"{ident:4} {verdict:18} {path[4:]:34} {op:26} {where}{note}")
print(", ".join(f"{n} {k}" for k, n in counts.items()))
present = len([r for r in sel if not r[4].startswith("named fault")
               and verdicts.get(r[0]) not in ("GONE", "NOBUILD")])
if not only and present < MIN_ROWS:
    print(f"mutants: only {present} rows present, {MIN_ROWS} needed (draw.py --add {MIN_ROWS})")
    bad += 1
sys.exit(1 if bad else 0)
PY
