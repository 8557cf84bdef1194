#!/usr/bin/env bash
# Build and run one test folder of dv/tests with Verilator; print PASS/FAIL/XFAIL per seed.
# Usage: dv/bin/run_test.sh NAME [BUILD_DIR]
# A test.cfg may list RUNS="label:+a,+b label2:+c": each run (plusargs comma-separated, added
# to ARGS) uses the one build, once per seed, and is reported as NAME/label. RUNS_ONLY=label
# in the environment runs only that run.
# Exit status: 0 when every seed passed (or the test is a known issue), 1 otherwise.
set -u
name="$1"
root="$(cd "$(dirname "$0")/../.." && pwd)"
build="${2:-$root/build/tests}/$name"
cfg="$root/dv/tests/$name/test.cfg"
TOP="" FILES="" ARGS="" SEEDS="1" KNOWN_ISSUE="" VFLAGS="" RUNS=""
[ -f "$cfg" ] || { echo "FAIL $name: no test.cfg"; exit 1; }
# shellcheck disable=SC1090
. "$cfg"
mkdir -p "$build"
cd "$root"
if ! verilator --binary --timing --assert -j 0 -Wall -Wno-fatal \
    --x-assign unique --x-initial unique -Irtl/pkg -Irtl/if \
    --top-module "$TOP" -f "$FILES" $VFLAGS \
    --Mdir "$build/obj" -o "V$TOP" >"$build/build.log" 2>&1; then
  if [ -n "$KNOWN_ISSUE" ]; then
    echo "XFAIL $name: build error (known issue: $KNOWN_ISSUE)"
    exit 0
  fi
  echo "FAIL $name: build error (see $build/build.log)"
  tail -n 20 "$build/build.log"
  exit 1
fi
status=0
[ -n "$RUNS" ] || RUNS=":"
for run in $RUNS; do
  label="${run%%:*}"
  [ -z "${RUNS_ONLY:-}" ] || [ "$label" = "$RUNS_ONLY" ] || continue
  run_args="${run#*:}"
  run_args="${run_args//,/ }"
  tag="$name${label:+/$label}"
  for seed in $SEEDS; do
    log="$build/run${label:+_$label}_seed$seed.log"
    timeout 1200 "$build/obj/V$TOP" +verilator+rand+reset+2 +verilator+seed+"$seed" \
      +seed="$seed" $ARGS $run_args >"$log" 2>&1
    rc=$?
    if [ $rc -eq 0 ] && grep -q "TEST PASSED" "$log" && ! grep -q -e "TEST FAILED" -e "%Error" "$log"
    then
      echo "PASS $tag seed=$seed"
    elif [ -n "$KNOWN_ISSUE" ]; then
      echo "XFAIL $tag seed=$seed (known issue: $KNOWN_ISSUE)"
    else
      echo "FAIL $tag seed=$seed rc=$rc (see $log)"
      grep -m 5 -e "TEST FAILED" -e "%Error" -e "ERROR" "$log"
      status=1
    fi
    grep -h "^MEASURED" "$log" || true
  done
done
exit $status
