#!/usr/bin/env bash
# Run every test folder of dv/tests (or the names given) in parallel and print one summary line
# "N passed, N failed". Known-issue tests (KNOWN_ISSUE set in test.cfg) are reported as XFAIL
# and counted apart. Exit status 1 when any other test failed.
set -u
root="$(cd "$(dirname "$0")/../.." && pwd)"
build="${BUILD_DIR:-$root/build/tests}"
jobs="${JOBS:-$(nproc)}"
cd "$root"
if [ $# -gt 0 ]; then
  names="$*"
else
  names="$(for d in dv/tests/*/; do [ -f "$d/test.cfg" ] && basename "$d"; done)"
fi
[ -n "$names" ] || { echo "no tests found"; echo "0 passed, 1 failed"; exit 1; }
mkdir -p "$build"
printf '%s\n' $names | xargs -P "$jobs" -I{} sh -c \
  "dv/bin/run_test.sh {} '$build' > '$build/{}.result' 2>&1; echo \$? > '$build/{}.rc'"
pass=0; fail=0; xfail=0
for n in $names; do
  cat "$build/$n.result"
  p=$(grep -c '^PASS' "$build/$n.result"); f=$(grep -c '^FAIL' "$build/$n.result")
  x=$(grep -c '^XFAIL' "$build/$n.result")
  pass=$((pass + p)); fail=$((fail + f)); xfail=$((xfail + x))
done
[ "$xfail" -gt 0 ] && echo "known issues: $xfail run(s) failed as listed in README (not counted)"
echo "$pass passed, $fail failed"
[ "$fail" -eq 0 ]
