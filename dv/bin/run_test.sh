#!/usr/bin/env bash
# Build and run one test folder of dv/tests with Verilator; print PASS/FAIL/XFAIL per run.
# Usage: dv/bin/run_test.sh NAME [BUILD_DIR]
# A test.cfg may list RUNS="label:+a,+b label2:+c": each run (plusargs comma-separated, added
# to ARGS) uses the one build, once per seed, and is reported as NAME/label. RUNS_ONLY=label
# in the environment runs only that run; a RUNS_ONLY that selects nothing is a failure.
# Known issues: KNOWN_ISSUE="reason" marks the runs listed in KNOWN_RUNS (all runs when empty)
# as expected to fail, and KNOWN_FAIL="regex" is what their log must show (grep -E; default
# "TEST FAILED"). Such a run is XFAIL only when it failed, did not time out, its log matches
# KNOWN_FAIL, and the known message is its only error: every %Error, ERROR or TEST FAILED
# line matches KNOWN_FAIL, apart from the bench's bare "TEST FAILED" verdict and the
# simulator's "Verilog $stop" after a failed assertion (an error of another kind, a "further
# errors not printed" line, a crash or a timeout make it FAIL). A
# listed run that passes is XPASS, also a failure (the known issue is stale). A build error is
# always FAIL.
# Build threads: VERILATOR_JOBS (default 2). HEAVY=1 in test.cfg builds under a lock in the
# build folder, so only one such build runs at a time, with at least two threads. RUN_JOBS=n
# in test.cfg runs n of the folder's runs at a time (default 1).
# Tiers (TIER in the environment): "all" (default) runs every run of RUNS once per seed of
# SEEDS; "test" (make test) runs the runs listed in TEST_RUNS (default all) once per seed of
# TEST_SEEDS (default SEEDS), and always the known-issue runs; "regress" (make regress) runs
# every run once per seed of SEEDS and of REGRESS_SEEDS. RUNS_ONLY selects from all runs.
# CPU time: the last line is "CPU NAME build=Bs run=Rs" (user + sys seconds of the build,
# zero when another folder built it, and the sum over the runs).
# Exit status: 0 when every run is PASS or XFAIL, 1 otherwise.
set -u
name="$1"
root="$(cd "$(dirname "$0")/../.." && pwd)"
build_root="${2:-$root/build/tests}"
build="$build_root/$name"
cfg="$root/dv/tests/$name/test.cfg"
TOP="" FILES="" ARGS="" SEEDS="1" KNOWN_ISSUE="" KNOWN_RUNS="" KNOWN_FAIL="" VFLAGS="" RUNS=""
HEAVY="" RUN_JOBS="" TEST_RUNS="" TEST_SEEDS="" REGRESS_SEEDS=""
[ -f "$cfg" ] || { echo "FAIL $name: no test.cfg"; exit 1; }
# shellcheck disable=SC1090
. "$cfg"
# --- Coverage (COVERAGE=1): line and branch points (--coverage-line), expression points
# (--coverage-expr), covergroup bins and cover properties (--coverage-user); no toggle points.
# The flags join VFLAGS, so the instrumented build is a build of its own (its own key). Each
# run writes <log without .log>.dat (cov_args, on the run's command line); every run,
# instrumented or not, first removes it, so that no stale file stands in for a run. A run that
# ends on $stop (a failed assertion or check) writes none; dv/coverage/report.py merges the files.
if [ "${COVERAGE:-0}" = 1 ]; then
  VFLAGS="$VFLAGS --coverage-line --coverage-expr --coverage-user"
fi
cov_args() {
  rm -f "${1%.log}.dat"
  [ "${COVERAGE:-0}" = 1 ] || return 0
  echo "+verilator+coverage+file+${1%.log}.dat"
}
# --- end of the coverage block.
# Without KNOWN_FAIL, a listed run must at least reach the bench's own verdict.
[ -n "$KNOWN_FAIL" ] || KNOWN_FAIL="TEST FAILED"
tier="${TIER:-all}"
case "$tier" in
  all | test | regress) ;;
  *)
    echo "FAIL $name: unknown TIER=$tier (all, test or regress)"
    exit 1
    ;;
esac
# The test tier is a subset of the suite: its runs and seeds must be listed in RUNS and SEEDS.
for l in $TEST_RUNS; do
  [[ " $RUNS " == *" $l:"* ]] || { echo "FAIL $name: TEST_RUNS names '$l', not in RUNS"; exit 1; }
done
for s in $TEST_SEEDS; do
  [[ " $SEEDS " == *" $s "* ]] || { echo "FAIL $name: TEST_SEEDS has $s, not in SEEDS"; exit 1; }
done
seeds="$SEEDS"
if [ "$tier" = test ] && [ -n "$TEST_SEEDS" ]; then
  seeds="$TEST_SEEDS"
elif [ "$tier" = regress ]; then
  for s in $REGRESS_SEEDS; do
    [[ " $seeds " == *" $s "* ]] || seeds="$seeds $s"
  done
fi
mkdir -p "$build"
cd "$root"
vjobs="${VERILATOR_JOBS:-2}"
# A HEAVY build is the longest path of a run of the suite: at least two threads.
[ -z "$HEAVY" ] || [ "$vjobs" -ge 2 ] || vjobs=2
build_cmd=(verilator --binary --timing --assert -j "$vjobs" -Wall -Wno-fatal
  --x-assign unique --x-initial unique -Irtl/pkg -Irtl/if
  --top-module "$TOP" -f "$FILES")
# shellcheck disable=SC2206
build_cmd+=($VFLAGS)
# Compiler optimization of the model's hot code (OPT_FAST; OPT_SLOW stays -O0 and the run-time
# library -Os), chosen by build / run CPU seconds measured with this script (its CPU line):
#   tb_phy_pair RFCTL, 8 runs: -Os 174 / 6, -O1 140 / 4, -O0 85 / 19;
#   tb_adapter_loopback_rfctl, 6 runs: -O1 86 / 7, -O0 59 / 38.
# -O1 builds faster than -Os and runs as fast; -O0 saves about a third of the build and runs
# four to eight times slower, which loses from about six runs of a bench on (make test runs
# 11 of that adapter bench and 29 of that PHY bench). OPT_FLAGS in the environment replaces
# the choice (for such measurements).
OPT_FLAGS="${OPT_FLAGS--MAKEFLAGS OPT_FAST=-O1}"
# shellcheck disable=SC2206
build_cmd+=($OPT_FLAGS)
# Folders with the same top, flags and file list share one build: its folder is named after
# them, and within one run_tests.sh invocation (RUN_ID) it is built once, under a lock that
# the other folders wait on.
key="$(printf '%s\n' "$TOP" "$VFLAGS" "$OPT_FLAGS" "$(cat "$FILES")" |
  sha1sum | cut -c1-12)"
obj="$build_root/.shared/$TOP-$key"
mkdir -p "$build_root/.shared"
build_cmd+=(--Mdir "$obj" -o "V$TOP")
if [ -n "$HEAVY" ]; then
  build_cmd=(flock "$build_root/.heavy_build.lock" "${build_cmd[@]}")
fi
# TOP_BUILD_LOCK (a file name, optional): the top-level benches (tb_top_*) build under it, so
# that invocations on one machine build one of them at a time.
if [ -n "${TOP_BUILD_LOCK:-}" ] && [ "${TOP#tb_top}" != "$TOP" ]; then
  build_cmd=(flock "$TOP_BUILD_LOCK" "${build_cmd[@]}")
fi
# Compiler cache in the build folder (not in HOME): every bench compiles the same Verilator
# run-time library (about 19 CPU-seconds at -Os), which the cache then compiles once.
# NO_CCACHE=1 turns it off (to measure build times); a caller's OBJCACHE (make mutants: one
# cache for all its copies) is kept.
if [ -z "${NO_CCACHE:-}" ] && [ -z "${OBJCACHE:-}" ] && command -v ccache >/dev/null 2>&1; then
  export OBJCACHE=ccache
  export CCACHE_DIR="$build_root/.ccache"
  export CCACHE_BASEDIR="$root"
fi
TIMEFORMAT="%U %S"
rm -f "$build"/*.cpu
stamp="$obj.built.${RUN_ID:-$$}"
(
  flock 9
  if [ -f "$stamp" ]; then
    echo "shared build $obj (built for another folder in this run)"
    exit 0
  fi
  rm -f "$obj".built.*
  { time "${build_cmd[@]}" 2>&1; } 2>"$build/build.cpu" && touch "$stamp"
) 9>"$obj.lock" >"$build/build.log" 2>&1
if [ ! -f "$stamp" ]; then
  echo "FAIL $name: build error (see $build/build.log)"
  tail -n 20 "$build/build.log"
  exit 1
fi
# Sum of "user sys" lines of the given files (bash's time keyword), in seconds.
cpu_sum() {
  cat "$@" 2>/dev/null | awk 'NF == 2 { t += $1 + $2 } END { printf "%.1f", t }'
}
# Runs: RUN_JOBS in test.cfg (default 1) runs of the one build at a time; each writes its
# verdict lines to its own file, printed in list order once all have ended.
run_one() {
  local tag="$1" known="$2" seed="$3" log="$4" run_args="$5" rc passed other
  # shellcheck disable=SC2086
  { time timeout 1200 "$obj/V$TOP" +verilator+rand+reset+2 +verilator+seed+"$seed" \
    +seed="$seed" $ARGS $run_args $(cov_args "$log") >"$log" 2>&1; } 2>"$log.cpu"
  rc=$?
  passed=0
  if [ $rc -eq 0 ] && grep -q "TEST PASSED" "$log" &&
    ! grep -q -e "TEST FAILED" -e "%Error" "$log"; then
    passed=1
  fi
  # Error lines that the known issue does not explain: simulator errors (%Error, also after a
  # time stamp) and report lines that start with ERROR (not trace lines that name a state
  # such as LS_LINKERROR).
  other="$(grep -e "%Error" -e "^ERROR" -e "TEST FAILED" "$log" | grep -v -x "TEST FAILED" |
    grep -v -E -e "^%Error: [^ ]+: Verilog \\\$stop$" -e "$KNOWN_FAIL" | head -n 5)"
  if [ "$known" -eq 0 ] && [ $passed -eq 1 ]; then
    echo "PASS $tag seed=$seed"
  elif [ "$known" -eq 1 ] && [ $passed -eq 1 ]; then
    echo "XPASS $tag seed=$seed (listed as known issue, passed: update test.cfg)"
    echo "BADRUN"
  elif [ "$known" -eq 1 ] && [ $rc -ne 124 ] && grep -q -E -e "$KNOWN_FAIL" "$log" &&
    [ -z "$other" ]; then
    echo "XFAIL $tag seed=$seed rc=$rc (known issue: $KNOWN_ISSUE)"
  else
    echo "FAIL $tag seed=$seed rc=$rc (see $log)"
    if [ "$known" -eq 1 ] && [ -n "$other" ]; then
      echo "  known issue listed, but the log has other errors:"
      printf '  %s\n' "$other"
    elif [ "$known" -eq 1 ]; then
      echo "  known issue listed, but the log lacks: $KNOWN_FAIL"
    fi
    grep -m 5 -e "TEST FAILED" -e "%Error" -e "ERROR" "$log"
    echo "BADRUN"
  fi
  grep -h "^MEASURED" "$log" || true
}
[ -n "$RUN_JOBS" ] && [ "$RUN_JOBS" -ge 1 ] 2>/dev/null || RUN_JOBS=1
status=0
ran=0
results=()
[ -n "$RUNS" ] || RUNS=":"
for run in $RUNS; do
  label="${run%%:*}"
  [ -z "${RUNS_ONLY:-}" ] || [ "$label" = "$RUNS_ONLY" ] || continue
  known=0
  if [ -n "$KNOWN_ISSUE" ]; then
    if [ -z "$KNOWN_RUNS" ] || [[ " $KNOWN_RUNS " == *" $label "* ]]; then
      known=1
    fi
  fi
  if [ "$tier" = test ] && [ -z "${RUNS_ONLY:-}" ] && [ -n "$TEST_RUNS" ] && [ $known -eq 0 ] &&
    [[ " $TEST_RUNS " != *" $label "* ]]; then
    continue
  fi
  run_args="${run#*:}"
  run_args="${run_args//,/ }"
  tag="$name${label:+/$label}"
  for seed in $seeds; do
    ran=$((ran + 1))
    log="$build/run${label:+_$label}_seed$seed.log"
    res="$log.result"
    rm -f "$res"
    results+=("$res")
    while [ "$(jobs -rp | wc -l)" -ge "$RUN_JOBS" ]; do
      wait -n
    done
    run_one "$tag" "$known" "$seed" "$log" "$run_args" >"$res" 2>&1 &
  done
done
wait
for res in "${results[@]}"; do
  if [ ! -f "$res" ]; then
    echo "FAIL $name: no verdict ($res)"
    status=1
    continue
  fi
  grep -v '^BADRUN$' "$res"
  ! grep -q '^BADRUN$' "$res" || status=1
done
echo "CPU $name build=$(cpu_sum "$build/build.cpu")s run=$(cpu_sum "$build"/*.log.cpu)s"
if [ $ran -eq 0 ]; then
  echo "FAIL $name: no run selected (RUNS_ONLY=${RUNS_ONLY:-})"
  exit 1
fi
exit $status
