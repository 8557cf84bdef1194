#!/usr/bin/env python3
"""Coverage report of one instrumented make test (COVERAGE=1): merge, table, cover points.

Usage: report.py TEST_BUILD_DIR OUT_DIR

Reads the folder summaries TEST_BUILD_DIR/<folder>.result that dv/bin/run_tests.sh wrote, and
for every run they list the data file TEST_BUILD_DIR/<folder>/run[_<label>]_seed<n>.dat that
the run wrote. A PASS run without its file fails the report; an XFAIL run (a known issue) that
ended on $stop writes none and is counted apart; a FAIL or XPASS run fails it. The files are
merged with verilator_coverage (OUT_DIR/merged.dat, annotated sources in OUT_DIR/annotate),
then the merged points of rtl/ are counted per unit folder. A point is one coverage point of
one source location, whatever the instance: covered when any instance of it, in any run and
either configuration, counted at least once. Columns: lines = Verilator's line points (one per
block of statements: a process or continuous block, each case item, the statements under an if
or else if), branches = its branch points (each arm of an if, the else included when not
written, and the two arms of a ?: operator), expressions = its expression points (each smallest
combination of a condition's terms that decides its value, e.g. "(a==1 && b==0) => 0").
exclusions.txt removes points, each rule with its reason; cover_points.txt lists the test
plan's cover points (covergroup bins and cover properties), each of which must be reached.
Fails (exit 1) on a missing data file, a unit below FLOOR percent of lines or branches, a
listed cover point not reached, an exclusion without reason, that matches nothing or matches a
point that is covered, or a known-unreached cover point that was reached.
"""
import collections
import os
import re
import subprocess
import sys

FLOOR = 90.0  # the requirements' sign-off floor per unit, lines and branches
TARGET = 95.0  # the specification's target per unit, lines and branches
EXPR_TARGET = 90.0  # the specification's target for expressions
UNITS = ["adapter", "phy", "ltsm", "sideband", "prot_tx", "prot_rx", "prot_trk", "regs",
         "common", "top", "tech", "pkg", "if"]
SHARED = ["tech", "pkg", "if"]  # in the table only when they have points
KINDS = ["line", "branch", "expr"]
HERE = os.path.dirname(os.path.abspath(__file__))
ROOT = os.path.abspath(os.path.join(HERE, "..", ".."))
VERDICT = re.compile(r"^(PASS|FAIL|XFAIL|XPASS) (\S+) seed=(\d+)")


def fail(msg, errors):
    print("ERROR " + msg)
    errors.append(msg)


def collect_runs(test_dir, errors):
    """Data files of the runs the folder summaries list; counts per verdict."""
    files, counts, stopped = [], collections.Counter(), []
    results = sorted(f for f in os.listdir(test_dir) if f.endswith(".result"))
    folders = [f[:-len(".result")] for f in results]
    expected = sorted(d for d in os.listdir(os.path.join(ROOT, "dv", "tests"))
                      if os.path.isfile(os.path.join(ROOT, "dv", "tests", d, "test.cfg")))
    missing = [d for d in expected if d not in folders]
    for d in missing:
        fail(f"{d}: no result in {test_dir} (make test did not run it)", errors)
    # The figures below come from these folders only: a partial suite says so.
    print(f"folders: {len(expected) - len(missing)} of {len(expected)} with results"
          f"{': ' + ' '.join(d for d in expected if d in folders) if missing else ' (all)'}")
    for folder in folders:
        if folder not in expected:
            continue
        with open(os.path.join(test_dir, folder + ".result")) as f:
            lines = f.read().splitlines()
        verdicts = [m for m in map(VERDICT.match, lines) if m]
        if not verdicts:
            fail(f"{folder}: no run verdict in its result", errors)
        for m in verdicts:
            verdict, tag, seed = m.groups()
            label = tag.split("/", 1)[1] if "/" in tag else ""
            dat = os.path.join(test_dir, folder,
                               f"run{'_' + label if label else ''}_seed{seed}.dat")
            counts[verdict] += 1
            if os.path.isfile(dat):
                files.append(dat)
            elif verdict == "XFAIL":
                stopped.append(f"{tag} seed={seed}")
            else:
                fail(f"{tag} seed={seed} ({verdict}): no coverage data {dat} "
                     "(run make test with COVERAGE=1)", errors)
            if verdict in ("FAIL", "XPASS"):
                fail(f"{tag} seed={seed}: {verdict} in make test", errors)
    return files, counts, stopped


def parse(path):
    """Points of a coverage data file: list of (fields dict, count)."""
    points = []
    with open(path, encoding="utf-8", errors="replace") as f:
        for line in f:
            if not line.startswith("C '"):
                continue
            key, count = line[3:].rstrip("\n").rsplit("' ", 1)
            fields = dict(kv.split("\x02", 1) for kv in key.split("\x01")[1:])
            points.append((fields, int(count)))
    return points


def source_lines(path, cache={}):
    if path not in cache:
        try:
            with open(os.path.join(ROOT, path), encoding="utf-8") as f:
                cache[path] = f.read().splitlines()
        except OSError:
            cache[path] = None
    return cache[path]


def read_rules(path, errors):
    """exclusions.txt: '<kind> <file> <arg> -- <reason>', kinds line, function, range."""
    rules = []
    with open(path) as f:
        for num, raw in enumerate(f, 1):
            text = raw.strip()
            if not text or text.startswith("#"):
                continue
            head, sep, reason = text.partition(" -- ")
            words = head.split(None, 2)
            if not sep or not reason.strip() or len(words) < 3:
                fail(f"{path}:{num}: not '<kind> <file> <arg> -- <reason>'", errors)
                continue
            kind, src, arg = words
            lines = source_lines(src)
            if lines is None:
                fail(f"{path}:{num}: no file {src}", errors)
                continue
            span = set()
            if kind == "line":
                span = {i + 1 for i, t in enumerate(lines) if re.search(arg, t)}
            elif kind == "function":
                start = None
                for i, t in enumerate(lines):
                    head_re = r"\bfunction\b.*\b" + re.escape(arg) + r"\s*\("
                    if start is None and re.search(head_re, t):
                        start = i
                    elif start is not None and re.search(r"\bendfunction\b", t):
                        span |= set(range(start + 1, i + 2))
                        start = None
            elif kind == "range":
                first, _, last = arg.partition(" .. ")
                start = None
                for i, t in enumerate(lines):
                    if start is None and re.search(first, t):
                        start = i
                    elif start is not None and re.search(last, t):
                        span |= set(range(start + 1, i + 2))
                        start = None
            else:
                fail(f"{path}:{num}: unknown kind {kind}", errors)
                continue
            if not span:
                fail(f"{path}:{num}: matches no line of {src}", errors)
            rules.append({"num": num, "file": src, "lines": span, "reason": reason.strip(),
                          "used": 0, "text": text})
    return rules


def main():
    if len(sys.argv) != 3:
        sys.exit(__doc__)
    test_dir, out = sys.argv[1], sys.argv[2]
    errors = []
    if not os.path.isdir(test_dir):
        print(f"ERROR no test build folder {test_dir}")
        sys.exit(1)
    os.makedirs(out, exist_ok=True)
    files, counts, stopped = collect_runs(test_dir, errors)
    verdicts = ", ".join(f"{v} {k}" for k, v in sorted(counts.items()))
    print(f"runs: {sum(counts.values())} ({verdicts});"
          f" {len(files)} coverage data files; {len(stopped)} known-issue runs ended on $stop"
          " and wrote none:")
    for s in stopped:
        print(f"  no data (ended on $stop): {s}")
    if not files:
        fail("no coverage data file at all", errors)
        sys.exit(1)
    merged = os.path.join(out, "merged.dat")
    lst = os.path.join(out, "files.txt")
    with open(lst, "w") as f:
        f.write("\n".join(files) + "\n")
    # verilator_coverage takes the files on its command line: in batches, merged in turn.
    part = None
    for i in range(0, len(files), 200):
        batch = files[i:i + 200] + ([part] if part else [])
        nxt = os.path.join(out, f"merged_{i}.dat")
        r = subprocess.run(["verilator_coverage", "--write", nxt] + batch,
                           capture_output=True, text=True)
        if r.returncode != 0:
            print(r.stdout + r.stderr)
            fail("verilator_coverage --write failed", errors)
            sys.exit(1)
        if part:
            os.remove(part)
        part = nxt
    os.replace(part, merged)
    r = subprocess.run(["verilator_coverage", "--annotate", os.path.join(out, "annotate"),
                        "--annotate-min", "1", merged], capture_output=True, text=True, cwd=ROOT)
    if r.returncode != 0:
        print(r.stdout + r.stderr)
        fail("verilator_coverage --annotate failed", errors)

    # One point per source location and kind, summed over instances.
    pts = collections.defaultdict(int)
    users = collections.defaultdict(int)
    for fields, count in parse(merged):
        src = fields.get("f", "")
        kind = fields.get("t", "")
        if kind in ("user", "covergroup"):
            users[fields.get("h", "")] += count
            continue
        if not src.startswith("rtl/") or kind not in KINDS:
            continue
        key = (src, int(fields.get("l", "0")), fields.get("n", ""), kind, fields.get("o", ""))
        pts[key] += count

    rules = read_rules(os.path.join(HERE, "exclusions.txt"), errors)
    table = {u: {k: [0, 0, 0] for k in KINDS} for u in UNITS}  # covered, total, excluded
    missed = collections.defaultdict(list)
    for (src, line, col, kind, comment), count in sorted(pts.items()):
        unit = src.split("/")[1]
        if unit not in table:
            fail(f"{src}: rtl folder {unit} is not a unit of the table", errors)
            continue
        rule = next((r for r in rules if r["file"] == src and line in r["lines"]), None)
        if rule:
            rule["used"] += 1
            table[unit][kind][2] += 1
            if count > 0:
                fail(f"exclusion line {rule['num']} covers {src}:{line} ({kind} {comment}), "
                     "which was reached: the exclusion is wrong", errors)
            continue
        table[unit][kind][1] += 1
        if count > 0:
            table[unit][kind][0] += 1
        else:
            missed[unit].append(f"{src}:{line} {kind} {comment}")
    for r in rules:
        if r["used"] == 0:
            fail(f"exclusion line {r['num']} excludes no point: {r['text']}", errors)

    def pct(c, t):
        return 100.0 * c / t if t else 100.0

    print()
    print(f"{'unit':<12}{'lines':>18}{'branches':>18}{'expressions':>18}  excluded  verdict")
    totals = {k: [0, 0, 0] for k in KINDS}
    for u in UNITS:
        row = table[u]
        if not any(row[k][1] + row[k][2] for k in KINDS):
            if u not in SHARED:
                fail(f"rtl/{u}: no coverage point (not built with coverage?)", errors)
            continue
        cells = []
        for k in KINDS:
            c, t, x = row[k]
            totals[k] = [a + b for a, b in zip(totals[k], row[k])]
            cells.append(f"{c}/{t} {pct(c, t):5.1f}%")
        lp, bp, ep = (pct(row[k][0], row[k][1]) for k in KINDS)
        if lp < FLOOR or bp < FLOOR:
            verdict = f"below {FLOOR:.0f}% floor"
            fail(f"rtl/{u}: lines {lp:.1f}%, branches {bp:.1f}%, below the {FLOOR:.0f}% floor",
                 errors)
        elif lp < TARGET or bp < TARGET:
            verdict = f"floor met, {TARGET:.0f}% target not met"
        else:
            verdict = f"{TARGET:.0f}% target met"
        if ep < EXPR_TARGET:
            verdict += f"; expr below {EXPR_TARGET:.0f}%"
        excl = sum(row[k][2] for k in KINDS)
        print(f"rtl/{u:<8}" + "".join(f"{c:>18}" for c in cells) + f"  {excl:>8}  {verdict}")
    print("all rtl     " + "".join(
        f"{f'{c}/{t} {pct(c, t):5.1f}%':>18}" for c, t, _ in (totals[k] for k in KINDS)))
    with open(os.path.join(out, "missed.txt"), "w") as f:
        for u in UNITS:
            for m in missed[u]:
                f.write(m + "\n")
    print(f"points not reached: {out}/missed.txt; annotated sources: {out}/annotate")

    # Cover points: '[known] <point name regex> [-- reason]'. A point name is the 'h' field of
    # Verilator's data: <covergroup>.<coverpoint>.<bin> (Verilator names a class's covergroup
    # __vlAnonCG_<name>, without the class) or <instance path>.<cover property label>.
    print()
    reached = unreached = known = 0
    listed = set()
    with open(os.path.join(HERE, "cover_points.txt")) as f:
        for num, raw in enumerate(f, 1):
            text = raw.strip()
            if not text or text.startswith("#"):
                continue
            head, sep, reason = text.partition(" -- ")
            words = head.split()
            is_known = words[:1] == ["known"]
            if is_known:
                words = words[1:]
            if len(words) != 1 or (is_known and not reason.strip()):
                fail(f"cover_points.txt:{num}: not '[known] <point regex> [-- reason]'", errors)
                continue
            name = words[0]
            names = [h for h in users if re.fullmatch(name, h)]
            listed.update(names)
            hits = [users[h] for h in names]
            if not hits:
                fail(f"cover point {name}: no such point in the data", errors)
                continue
            total = sum(hits)
            if is_known and total > 0:
                fail(f"cover point {name}: listed as not reached, reached {total} times "
                     "(update cover_points.txt)", errors)
            elif is_known:
                known += 1
                print(f"KNOWN   {name}: not reached ({reason.strip()})")
            elif total > 0:
                reached += 1
                print(f"REACHED {name}: {total}")
            else:
                unreached += 1
                fail(f"cover point {name}: not reached", errors)
    for h in sorted(set(users) - listed):
        fail(f"cover point {h} of the data is not listed in cover_points.txt", errors)
    print(f"cover points: {reached} reached, {unreached} not reached, "
          f"{known} known not reached")
    print()
    if errors:
        print(f"coverage FAILED: {len(errors)} error(s)")
        sys.exit(1)
    print("coverage PASSED")


if __name__ == "__main__":
    main()
