#!/usr/bin/env bash
# Run every test folder of dv/tests (or the names given) in parallel and print one summary line
# "N passed, N failed". Known-issue runs that failed as listed (XFAIL) are counted apart.
# Parallelism: JOBS folders at a time (default nproc / 2, at least 2), each Verilator build with
# VERILATOR_JOBS threads (default nproc / JOBS, so the builds together never use more threads
# than the machine has). Folders marked HEAVY in their test.cfg start first, then the other
# top-level folders (top_*), then the rest: the longest builds do not wait for a free slot.
# Folders that share another folder's build come last.
# TIER (all, test or regress; see run_test.sh) selects the runs and seeds of each folder.
# Each folder's result ends with its "CPU NAME build=Bs run=Rs" line (user + sys seconds);
# the last lines are the CPU total over the folders and the wall time.
# Exit status 1 when any folder's run_test.sh failed, when a result is missing, or when
# nothing ran.
set -u
root="$(cd "$(dirname "$0")/../.." && pwd)"
build="${BUILD_DIR:-$root/build/tests}"
cpus="$(nproc)"
# At least two folders at a time: a folder's runs and the single-threaded part of its build
# leave a core idle otherwise, on a two-core machine half of it.
jobs="${JOBS:-$((cpus / 2))}"
[ -n "${JOBS:-}" ] || [ "$jobs" -ge 2 ] || jobs=2
[ "$jobs" -ge 1 ] || jobs=1
vjobs="${VERILATOR_JOBS:-$((cpus / jobs))}"
[ "$vjobs" -ge 1 ] || vjobs=1
export VERILATOR_JOBS="$vjobs"
# One id per invocation: folders that share a build build it once (run_test.sh).
export RUN_ID="$$"
cd "$root"
if [ $# -gt 0 ]; then
  names="$*"
else
  names="$(for d in dv/tests/*/; do [ -f "$d/test.cfg" ] && basename "$d"; done)"
fi
[ -n "$names" ] || { echo "no tests found"; echo "0 passed, 1 failed"; exit 1; }
# A folder whose bench another folder builds (same top, flags and file list: run_test.sh's
# shared build) goes after all the others, so that it does not hold a slot while it waits.
heavy="" top="" rest="" shared="" keys=" "
for n in $names; do
  key="$(
    TOP="" VFLAGS="" FILES=""
    # shellcheck disable=SC1090
    . "dv/tests/$n/test.cfg" 2>/dev/null
    printf '%s\n' "$TOP" "$VFLAGS" "$(cat "$FILES" 2>/dev/null)" | sha1sum | cut -c1-12
  )"
  if [[ "$keys" == *" $key "* ]]; then
    shared="$shared $n"
    continue
  fi
  keys="$keys$key "
  if grep -q '^HEAVY=1' "dv/tests/$n/test.cfg" 2>/dev/null; then
    heavy="$heavy $n"
  elif [ "${n#top_}" != "$n" ]; then
    top="$top $n"
  else
    rest="$rest $n"
  fi
done
order="$heavy $top $rest $shared"
mkdir -p "$build"
for n in $names; do rm -f "$build/$n.result" "$build/$n.rc"; done
echo "running $(echo "$names" | wc -w) test folder(s), $jobs at a time, $vjobs build threads each" \
  "(TIER=${TIER:-all})"
start="$(date +%s)"
printf '%s\n' $order | xargs -P "$jobs" -I{} sh -c \
  "dv/bin/run_test.sh {} '$build' > '$build/{}.result' 2>&1; echo \$? > '$build/{}.rc'"
pass=0; fail=0; xfail=0; bad=0
for n in $names; do
  if [ ! -f "$build/$n.result" ] || [ ! -f "$build/$n.rc" ]; then
    echo "FAIL $n: no result"
    bad=$((bad + 1))
    continue
  fi
  cat "$build/$n.result"
  p=$(grep -c '^PASS' "$build/$n.result"); f=$(grep -c -e '^FAIL' -e '^XPASS' "$build/$n.result")
  x=$(grep -c '^XFAIL' "$build/$n.result")
  pass=$((pass + p)); fail=$((fail + f)); xfail=$((xfail + x))
  rc="$(cat "$build/$n.rc")"
  if [ "$rc" != "0" ] && [ "$f" -eq 0 ]; then
    echo "FAIL $n: exit status $rc"
    bad=$((bad + 1))
  fi
done
fail=$((fail + bad))
wall=$(($(date +%s) - start))
for n in $names; do cat "$build/$n.result" 2>/dev/null; done | awk -v wall="$wall" '
  /^CPU / { sub("build=", "", $3); sub("run=", "", $4); b += $3; r += $4; n++ }
  END { printf "CPU total: build %.0fs, run %.0fs, build+run %.0fs over %d folder(s); " \
    "wall %ds\n", b, r, b + r, n, wall }'
[ "$xfail" -eq 0 ] || echo "known issues: $xfail run(s) failed as their test.cfg lists (apart)"
echo "$pass passed, $fail failed"
if [ $((pass + xfail)) -eq 0 ]; then
  echo "nothing ran"
  exit 1
fi
[ "$fail" -eq 0 ]
