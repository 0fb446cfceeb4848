#!/usr/bin/env bash
# Run the unit testbenches or the top-level tests and record one line per test.
# Usage: run_suite.sh unit|top|build|tests (top is build, then tests)
# With LDSP_COVERAGE=1 every run is instrumented and leaves its data in $BUILD/coverage/dat.
set -u
kind=$1
root=$(cd "$(dirname "$0")/../.." && pwd)
build=$(realpath -m "${BUILD:-build}")
export BUILD=$build
jobs=${JOBS:-2}
results=$build/results
dat=$build/coverage/dat
known_list=$root/dv/tests/known_fail.list
# TEST_LIST picks another list of top-level tests, in the format of the default one
test_list=${TEST_LIST:-$root/dv/tests/ldsp_tests.list}
# Wall-clock limits of a run. A unit testbench builds in the same command. On
# a machine at a load average of about 19, the MAC testbench and vec_readout
# (about 400 s of CPU) both passed 900 s.
limit=${TEST_TIMEOUT:-1800}
# shellcheck source=dv/scripts/sim_env.sh
. "$root/dv/scripts/sim_env.sh"
mkdir -p "$results"

is_known() {
  [ -f "$known_list" ] && grep -qx "$1" <(sed 's/[[:space:]]*#.*//' "$known_list")
}

# Raw lines are "status name exit data seconds"; data says whether a coverage file was written.
record() {  # raw out
  local status name rc data
  : > "$2"
  while read -r status name rc data _; do
    if [ "$status" = PASS ]; then
      echo "PASS $name" >> "$2"
    elif is_known "$name"; then
      echo "KNOWN $name" >> "$2"
    else
      echo "FAIL $name" >> "$2"
    fi
    echo "$status $name"
  done < "$1"
}

# UNIT TESTBENCHES
# Each runs from its own build folder, so a coverage file named by default lands there.
run_unit() {
  local dir=$1 unit work log rc status=FAIL data=no
  SECONDS=0
  unit=$(basename "$dir")
  work=$build/unit/$unit
  log=$build/unit/$unit.log
  mkdir -p "$work"
  rm -f "$work/coverage.dat" "$dat/unit_$unit.dat"
  if [ -f "$dir/run.sh" ]; then
    (cd "$work" && LDSP_VERILATOR_FLAGS=$(ldsp_verilator_flags "$unit") \
      timeout "$limit" bash "$dir/run.sh" "$work") > "$log" 2>&1
    rc=$?
  else
    rc=127
  fi
  if [ $rc -eq 0 ] && grep -q PASS "$log" && ! grep -q FAIL "$log"; then
    status=PASS
  fi
  if [ -f "$work/coverage.dat" ]; then
    mv "$work/coverage.dat" "$dat/unit_$unit.dat"
    data=yes
  fi

  # CI keeps the logs and drops the objects once the run and its data are written
  if [ "${LDSP_TIDY:-0}" = 1 ]; then
    find "$work" -mindepth 1 -maxdepth 1 -type d -name 'obj*' -exec rm -rf {} +
  fi
  echo "$status unit_$unit $rc $data $SECONDS"
}

units() {
  mkdir -p "$build/unit" "$dat"
  export -f run_unit ldsp_verilator_flags ldsp_with_core ldsp_with_token
  export build dat limit ldsp_cover_waivers ldsp_uncovered_units
  # longest builds first
  local dirs=() dir
  for dir in vmac iss lsu; do
    [ -d "$root/dv/unit/$dir" ] && dirs+=("$root/dv/unit/$dir/")
  done
  for dir in "$root"/dv/unit/*/; do
    grep -qxF "$dir" <(printf '%s\n' "${dirs[@]}") || dirs+=("$dir")
  done
  printf '%s\n' "${dirs[@]}" | xargs -P "$jobs" -n 1 bash -c 'ldsp_with_core run_unit "$0"' > "$results/unit.raw"
  record "$results/unit.raw" "$results/unit.txt"
  grep -v '^PASS' "$results/unit.raw" | while read -r _ name _; do
    tail -5 "$build/unit/${name#unit_}.log"
  done
}

# TOP-LEVEL TESTBENCH
tbdir=$build/tb

build_tb() {
  rm -f "$results/tb_build.txt"
  mkdir -p "$tbdir"
  if (cd "$root" && ldsp_build_tb "$tbdir" "$jobs") > "$tbdir/build.log" 2>&1; then
    # The tests need only the executable, and the objects stay in the cache
    if [ "${LDSP_TIDY:-0}" = 1 ]; then
      find "$tbdir" -maxdepth 1 -type f ! -name Vldsp_tb ! -name '*.log' -delete
    fi
    echo "PASS tb_build" | tee "$results/tb_build.txt"
  else
    tail -30 "$tbdir/build.log"
    echo "FAIL tb_build" | tee "$results/tb_build.txt"
  fi
}

# The longest test (vec_readout) runs over 300,000 cycles and takes minutes when instrumented.
run_one() {
  local name=$1 seed=$2 rc status=FAIL data=no cover=()
  SECONDS=0
  if [ "${LDSP_COVERAGE:-0}" = 1 ]; then
    rm -f "$dat/top_$name.dat"
    cover=(+verilator+coverage+file+"$dat/top_$name.dat")
  fi
  (cd "$root" && timeout "$limit" "$tbdir/Vldsp_tb" +TEST="$name" +verilator+seed+"$seed" \
    +verilator+rand+reset+2 +sram_seed="$seed" "${cover[@]}") > "$build/logs/$name.log" 2>&1
  rc=$?
  if [ $rc -eq 0 ] && grep -q "TEST $name PASS" "$build/logs/$name.log"; then
    status=PASS
  fi
  [ -f "$dat/top_$name.dat" ] && data=yes
  echo "$status $name $rc $data $SECONDS"
}

# Longest first, so that no long test starts last. The times are those of the
# last run in this build folder, or else those of the slowest tests in CI.
slowest="vec_readout scrub_dma_write cover_scrub_interval cover_ptcm_scrub scrub_pass_time cover_ptcm_inject
  scrub_walk hold_forward_sweep scrub_dtcm replay_random_s1 scalar_irq dma_bursts"

ordered() {  # name seed lines on stdin
  local times=$build/logs/test_times.txt
  if [ -s "$times" ]; then
    awk 'NR == FNR {t[$1] = $2; next} {print (($1 in t) ? t[$1] : 0), NR, $0}' "$times" -
  else
    awk -v list="$slowest" 'BEGIN {n = split(list, s, " "); for (i = 1; i <= n; i++) rank[s[i]] = n - i + 1}
      {print (($1 in rank) ? rank[$1] : 0), NR, $0}'
  fi | sort -k1,1nr -k2,2n | cut -d' ' -f3-
}

tests() {
  if [ ! -f "$results/tb_build.txt" ]; then
    echo "FAIL tb_build" > "$results/top.txt"
    return
  elif ! grep -qx "PASS tb_build" "$results/tb_build.txt"; then
    : > "$results/top.txt"
    return
  fi
  mkdir -p "$build/logs" "$dat"
  export -f run_one ldsp_with_core ldsp_with_token
  export tbdir build dat root limit
  sed 's/[[:space:]]*#.*//;/^$/d' "$test_list" | awk '{print $1, ($2 == "" ? 1 : $2)}' \
    | ordered | xargs -P "$jobs" -n 2 bash -c 'ldsp_with_core run_one "$0" "$1"' > "$results/top.raw"
  awk '{print $2, $5}' "$results/top.raw" | sort -k2,2nr > "$build/logs/test_times.txt"
  record "$results/top.raw" "$results/top.txt"
}

case $kind in
  unit) units ;;
  build) build_tb ;;
  tests) tests ;;
  top)
    build_tb
    tests
    ;;
  *)
    echo "usage: $0 unit|top|build|tests" >&2
    exit 2
    ;;
esac
exit 0
