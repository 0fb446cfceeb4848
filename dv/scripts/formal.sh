#!/usr/bin/env bash
# Run every SymbiYosys proof in formal/ and record its result, kind and depth.
set -u
root=$(cd "$(dirname "$0")/../.." && pwd)
build=$(realpath -m "${BUILD:-build}")
work=$build/formal
results=$build/results
out=$results/formal.txt
limit=${FORMAL_TIMEOUT:-1800}
mkdir -p "$work" "$results"
: > "$out"

if ! command -v sby > /dev/null || ! command -v yosys > /dev/null; then
  echo "FAIL formal_tools" | tee -a "$out"
  exit 1
fi

# One line per task: file, task and what the proof claims. A task listed here
# whose file is missing fails.
tasks=$(sed 's/[[:space:]]*#.*//;/^$/d' "$root/formal/proofs.list")
[ -n "$tasks" ] || { echo "FAIL formal_list" | tee -a "$out"; exit 1; }

known_list=$root/dv/tests/known_fail.list
is_known() {
  [ -f "$known_list" ] && grep -qx "$1" <(sed 's/[[:space:]]*#.*//' "$known_list")
}

# A proof that fails and is listed as a known failure is recorded as KNOWN,
# as a listed test is, and does not fail the target.
failed=0
while read -r file task claim; do
  name=${file%.sby}_$task
  log=$work/$name.log
  SECONDS=0
  if [ ! -f "$root/formal/$file" ]; then
    status=MISSING
  else
    (cd "$root/formal" && timeout "$limit" sby -f -d "$work/$name" "$file" "$task") > "$log" 2>&1
    status=$(sed -n 's/.*DONE (\([A-Z]*\),.*/\1/p' "$log" | tail -1)
    [ -n "$status" ] || status=ERROR
  fi
  if [ "$status" = PASS ]; then
    echo "PASS formal_$name" >> "$out"
    echo "PASS $name: $claim (${SECONDS}s)"
  else
    if is_known "formal_$name" && [ "$status" = FAIL ]; then
      echo "KNOWN formal_$name" >> "$out"
    else
      echo "FAIL formal_$name" >> "$out"
      failed=1
    fi
    echo "FAIL $name: $status after ${SECONDS}s, see $log"
    grep -E "failed assertion|ERROR" "$log" | head -5
  fi
done <<< "$tasks"
exit $failed
