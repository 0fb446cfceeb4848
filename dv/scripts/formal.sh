#!/usr/bin/env bash
# Run the SymbiYosys proofs of formal/proofs.list and record their result, kind and depth.
# With "first" only the first task of the list runs, and with "rest" the others.
set -u
part=${1:-}
root=$(cd "$(dirname "$0")/../.." && pwd)
build=$(realpath -m "${BUILD:-build}")
jobs=${JOBS:-2}
work=$build/formal
results=$build/results
out=$results/formal${part:+_$part}.txt
# abc pdr on the data TCM arbiter took 224 s alone and 1,047 s on a machine
# loaded five times over, so a proof gets an hour.
limit=${FORMAL_TIMEOUT:-3600}
known_list=$root/dv/tests/known_fail.list
mkdir -p "$work" "$results"
: > "$out"

if ! command -v sby > /dev/null || ! command -v yosys > /dev/null; then
  echo "FAIL formal_tools" | tee -a "$out"
  exit 1
fi

# One line per task: file, task and what a pass shows. A task listed here
# whose file is missing fails.
tasks=$(sed 's/[[:space:]]*#.*//;/^$/d' "$root/formal/proofs.list")
case $part in
  '') ;;
  first) tasks=$(echo "$tasks" | head -1) ;;
  rest) tasks=$(echo "$tasks" | tail -n +2) ;;
  *) echo "FAIL formal_part $part" | tee -a "$out"; exit 1 ;;
esac
[ -n "$tasks" ] || { echo "FAIL formal_list" | tee -a "$out"; exit 1; }

run_task() {  # file task claim...
  local file=$1 task=$2 name status
  shift 2
  name=${file%.sby}_$task
  SECONDS=0
  if [ ! -f "$root/formal/$file" ]; then
    status=MISSING
  else
    (cd "$root/formal" && timeout "$limit" sby -f -d "$work/$name" "$file" "$task") \
      > "$work/$name.log" 2>&1
    status=$(sed -n 's/.*DONE (\([A-Z]*\),.*/\1/p' "$work/$name.log" | tail -1)
  fi
  echo "${status:-ERROR} $name ${SECONDS}s $*"
}
export -f run_task
export root work limit

# A proof that finds a counterexample and is listed as a known failure is
# recorded as KNOWN, as a listed test is, and does not fail the target.
failed=0
while read -r status name time claim; do
  if [ "$status" = PASS ]; then
    echo "PASS formal_$name" >> "$out"
    echo "PASS $name: $claim ($time)"
    continue
  fi
  if [ "$status" = FAIL ] && [ -f "$known_list" ] \
     && grep -qx "formal_$name" <(sed 's/[[:space:]]*#.*//' "$known_list"); then
    echo "KNOWN formal_$name" >> "$out"
  else
    echo "FAIL formal_$name" >> "$out"
    failed=1
  fi
  echo "$status $name after $time, see $work/$name.log"
  grep -E "failed assertion|ERROR" "$work/$name.log" 2> /dev/null | head -5
done < <(echo "$tasks" | xargs -P "$jobs" -L 1 bash -c 'run_task "$@"' _)
exit $failed
