#!/usr/bin/env bash
# make formal: run every SymbiYosys proof of dv/formal (each .sby file, each of its tasks) and
# print one line per proof and a summary "N proved, N not proved". A proof is PROVED only when
# sby reports PASS; FAIL, UNKNOWN (undecided), ERROR, a missing status or the time-out
# (FORMAL_TIMEOUT seconds per proof, default 240) is NOT PROVED and fails the target.
# Proofs run FORMAL_JOBS at a time (default 2). Work folders: $BUILD_DIR (default build/formal).
set -u
here="$(cd "$(dirname "$0")" && pwd)"
root="$(cd "$here/../.." && pwd)"
out="${BUILD_DIR:-$root/build/formal}"
limit="${FORMAL_TIMEOUT:-240}"
export TMPDIR=/tmp
for tool in sby yosys yosys-abc yices-smt2; do
  command -v "$tool" >/dev/null 2>&1 || { echo "formal: required tool '$tool' is missing"; exit 1; }
done
mkdir -p "$out"
# One proof per .sby task: "file[:task]".
proofs=()
for sby in "$here"/*.sby; do
  name="$(basename "$sby" .sby)"
  tasks="$(awk '/^\[tasks\]/{t=1;next} /^\[/{t=0} t&&NF{print $1}' "$sby")"
  if [ -z "$tasks" ]; then
    proofs+=("$name")
  else
    for t in $tasks; do proofs+=("$name:$t"); done
  fi
done
if [ ${#proofs[@]} -eq 0 ]; then
  echo "formal: no proofs found"
  echo "0 proved, 1 not proved"
  exit 1
fi
run_one() {
  local p="$1" name task dir log status
  name="${p%%:*}"
  task=""
  [ "$p" = "$name" ] || task="${p#*:}"
  dir="$out/$name${task:+_$task}"
  log="$dir.log"
  rm -rf "$dir"
  (cd "$here" && timeout "$limit" sby -f -d "$dir" "$name.sby" $task) >"$log" 2>&1
  status="$(cat "$dir/status" 2>/dev/null | awk '{print $1}')"
  if [ "$status" = "PASS" ]; then
    echo "PROVED $p"
  else
    echo "NOT PROVED $p (${status:-no status, time-out or crash}; see $log)"
  fi
}
export -f run_one
export out here limit
printf '%s\n' "${proofs[@]}" | xargs -P "${FORMAL_JOBS:-2}" -I{} bash -c 'run_one {}' \
  > "$out/results.txt"
sort "$out/results.txt"
proved=$(grep -c '^PROVED' "$out/results.txt")
total=${#proofs[@]}
echo "$proved proved, $((total - proved)) not proved"
[ "$proved" -eq "$total" ]
