#!/usr/bin/env bash
# Run the unit testbenches or the top-level tests and record one line per test.
# Usage: run_suite.sh unit|top
set -u
kind=$1
root=$(cd "$(dirname "$0")/../.." && pwd)
build=$(realpath -m "${BUILD:-build}")
jobs=${JOBS:-2}
results=$build/results
mkdir -p "$results"
out=$results/$kind.txt
: > "$out"
known_list=$root/dv/tests/known_fail.list

is_known() {
  [ -f "$known_list" ] && grep -qx "$1" <(sed 's/[[:space:]]*#.*//' "$known_list")
}

record() {  # name status
  local name=$1 status=$2
  if [ "$status" = PASS ]; then
    echo "PASS $name" >> "$out"
  elif is_known "$name"; then
    echo "KNOWN $name" >> "$out"
  else
    echo "FAIL $name" >> "$out"
  fi
  echo "$status $name"
}

if [ "$kind" = unit ]; then
  mkdir -p "$build/unit"
  run_unit() {
    local dir=$1 unit
    unit=$(basename "$dir")
    local log=$build/unit/$unit.log
    if [ -f "$dir/run.sh" ] && timeout 900 bash "$dir/run.sh" "$build/unit/$unit" > "$log" 2>&1 \
       && grep -q PASS "$log" && ! grep -q FAIL "$log"; then
      echo "PASS unit_$unit"
    else
      echo "FAIL unit_$unit"
    fi
  }
  export -f run_unit
  export build
  ls -d "$root"/dv/unit/*/ | xargs -P "$jobs" -n 1 bash -c 'run_unit "$0"' > "$results/unit_raw.txt"
  while read -r status name; do
    record "$name" "$status"
    [ "$status" = PASS ] || tail -5 "$build/unit/${name#unit_}.log"
  done < "$results/unit_raw.txt"
  exit 0
fi

# TOP-LEVEL TESTS
tbdir=$build/tb
mkdir -p "$tbdir"
if command -v ccache > /dev/null; then
  export OBJCACHE=ccache CCACHE_DIR=$build/ccache
fi
if ! (cd "$root" && verilator --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style \
      -Wno-MULTIDRIVEN --x-initial unique --x-assign unique -O2 -j "$jobs" \
      --top-module ldsp_tb -f rtl/ldsp_core.f -f dv/ldsp_tb.f \
      -Mdir "$tbdir" -o Vldsp_tb) > "$tbdir/build.log" 2>&1; then
  tail -30 "$tbdir/build.log"
  record tb_build FAIL
  exit 0
fi
record tb_build PASS

list=$root/dv/tests/ldsp_tests.list
mkdir -p "$build/logs"
run_one() {
  local name=$1 seed=$2
  timeout 600 "$tbdir/Vldsp_tb" +TEST="$name" +verilator+seed+"$seed" \
    +verilator+rand+reset+2 +sram_seed="$seed" > "$build/logs/$name.log" 2>&1
  local rc=$?
  if [ $rc -eq 0 ] && grep -q "TEST $name PASS" "$build/logs/$name.log"; then
    echo "PASS $name"
  else
    echo "FAIL $name"
  fi
}
export -f run_one
export tbdir build
sed 's/[[:space:]]*#.*//;/^$/d' "$list" | awk '{print $1, ($2 == "" ? 1 : $2)}' \
  | xargs -P "$jobs" -n 2 bash -c 'run_one "$0" "$1"' > "$results/top_raw.txt"
while read -r status name; do
  record "$name" "$status"
done < "$results/top_raw.txt"
exit 0
