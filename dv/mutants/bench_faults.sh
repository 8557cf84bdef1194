#!/usr/bin/env bash
# Planted bench faults of dv/mutants/bench_faults.tsv: deliberate test bugs that either prevent
# the event a corner-case check needs or add a second error to a run listed as a known issue.
# All rows are applied to one copy of the tree (each old text found exactly once), where each
# is active only with its plusarg +bench_fault_<id>; the product has no such switch. Each
# row's run, with its plusarg, must FAIL: a PASS shows a check that passes without its event,
# an XFAIL a known-issue rule that lets another error through. A build error or a time-out
# is not a catch. The copy's runs without any plusarg are the baseline and must not FAIL
# other than as the product's.
# Columns: id, file, old text, new text ("\n" for a line break), test folder, run label
# ("-": all runs), what the fault does.
# Prints one line per row, CAUGHT or MISSED with the run's verdicts, and "N caught, N missed";
# exit status 1 when a row is missed or cannot be applied. BUILD_DIR (default
# build/bench_faults) holds the copy; BUILD_LOCK=<file> takes that lock around each build of a
# top-level folder (top_*);
# BENCH_FAULT_ROWS="b1 b3" runs only those rows.
set -u
root="$(cd "$(dirname "$0")/../.." && pwd)"
out="${BUILD_DIR:-$root/build/bench_faults}"
tsv="$root/dv/mutants/bench_faults.tsv"
for tool in rsync python3 verilator flock; do
  command -v "$tool" >/dev/null 2>&1 || { echo "bench_faults: '$tool' is missing"; exit 1; }
done
copy="$out/tree"
rm -rf "$copy"
mkdir -p "$copy"
rsync -a --exclude build --exclude .git "$root/" "$copy/"
python3 - "$copy" "$tsv" <<'PY' || exit 1
import sys
copy, tsv = sys.argv[1], sys.argv[2]
for line in open(tsv):
    if not line.strip() or line[0] == "#":
        continue
    r = line.rstrip("\n").split("\t")
    path = f"{copy}/{r[1]}"
    old, new = r[2].replace("\\n", "\n"), r[3].replace("\\n", "\n")
    text = open(path).read()
    if text.count(old) != 1:
        sys.exit(f"bench_faults: {r[0]}: old text found {text.count(old)} times in {r[1]}")
    open(path, "w").write(text.replace(old, new))
PY
caught=0
missed=0
run_id="bf$$"
while IFS=$'\t' read -r id file old new test label what; do
  case "$id" in "#"* | "") continue ;; esac
  if [ -n "${BENCH_FAULT_ROWS:-}" ] && [[ " $BENCH_FAULT_ROWS " != *" $id "* ]]; then continue; fi
  [ "$label" = "-" ] && label=""
  # The row's plusarg goes into the copy's test.cfg ARGS (not part of the build key).
  cfg="$copy/dv/tests/$test/test.cfg"
  cp "$cfg" "$cfg.orig"
  printf '\nARGS="${ARGS} +bench_fault_%s"\n' "$id" >>"$cfg"
  # Build alone under the lock (a run label that selects nothing only builds), then run.
  if [ -n "${BUILD_LOCK:-}" ] && [[ "$test" == top_* ]]; then
    flock "$BUILD_LOCK" env RUN_ID="$run_id" RUNS_ONLY=__build_only__ \
      "$copy/dv/bin/run_test.sh" "$test" "$copy/build/tests" >"$out/$id.build.txt" 2>&1
  fi
  RUN_ID="$run_id" RUNS_ONLY="$label" "$copy/dv/bin/run_test.sh" "$test" "$copy/build/tests" \
    >"$out/$id.txt" 2>&1
  mv "$cfg.orig" "$cfg"
  verdicts="$(grep -E "^(PASS|FAIL|XFAIL|XPASS) " "$out/$id.txt" | cut -d' ' -f1-3 | tr '\n' ';')"
  # Caught only when a run ran and failed: a missing run, a build error or a time-out is not.
  if grep -q -E "^(PASS|XFAIL) " "$out/$id.txt" || ! grep -q -E "^FAIL .* seed=" "$out/$id.txt" ||
    grep -q -e "build error" -e "rc=124" "$out/$id.txt"; then
    echo "MISSED $id ($what): $verdicts"
    missed=$((missed + 1))
  else
    echo "CAUGHT $id ($what): $verdicts"
    logs=("$copy/build/tests/$test"/run*"${label}"*.log)
    grep -h -E "^ERROR|known issue listed" "$out/$id.txt" "${logs[@]}" 2>/dev/null |
      sort -u | head -n 4 | sed 's/^/  /'
    caught=$((caught + 1))
  fi
done <"$tsv"
echo "$caught caught, $missed missed"
[ "$missed" -eq 0 ]
