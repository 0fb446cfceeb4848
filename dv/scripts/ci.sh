#!/usr/bin/env bash
# Lint, test, elaborate, measure coverage, run the proofs and the joined mutants, then print the
# closing count and the time of each step.
set -u
root=$(cd "$(dirname "$0")/../.." && pwd)
cd "$root"
export BUILD=$(realpath -m "${BUILD:-build}")
export JOBS=${JOBS:-$(nproc)}

# Every simulation is instrumented, so the tests and the coverage come from one
# run, and the mutant copies reuse the objects of these builds.
export LDSP_COVERAGE=1
# shellcheck source=dv/scripts/sim_env.sh
. dv/scripts/sim_env.sh
rm -rf "$BUILD/results" "$BUILD/coverage/dat"
mkdir -p "$BUILD/results" "$BUILD/coverage/dat"
res=$BUILD/results/checks.txt
times=$BUILD/ci_times.txt
: > "$times"
begin=$SECONDS

check() {  # name command...
  local name=$1; shift
  if "$@" > "$BUILD/$name.log" 2>&1; then
    echo "PASS $name" | tee -a "$res"
  else
    echo "FAIL $name" | tee -a "$res"
    tail -20 "$BUILD/$name.log"
  fi
}

timed() {  # name command...
  local name=$1 start=$SECONDS
  shift
  "$@"
  printf '%-15s %5ss, from %ss\n' "$name" $((SECONDS - start)) $((start - begin)) >> "$times"
}

# The top-level testbench builds while the short steps, the unit tests and the
# proofs run, because most of its build is the one large file of its test
# process on a single core.
timed tb_build bash dv/scripts/run_suite.sh build > "$BUILD/tb_build.log" 2>&1 &
tb_pid=$!
timed lint_verilator check lint_verilator make -s lint-verilator
timed lint_slang check lint_slang make -s lint-slang
timed elab check elab make -s elab
timed formal bash dv/scripts/formal.sh > "$BUILD/formal.log" 2>&1 &
formal_pid=$!
timed test_unit bash dv/scripts/run_suite.sh unit
wait $tb_pid
cat "$BUILD/tb_build.log"
timed test_top bash dv/scripts/run_suite.sh tests
timed coverage check coverage bash dv/scripts/coverage.sh merge
sed -n '/^RTL lines/,/Total:/p' "$BUILD/coverage/report.txt" 2> /dev/null
grep -E '^(MISS|MET)' "$BUILD/coverage/report.txt" 2> /dev/null
wait $formal_pid
cat "$BUILD/formal.log"

# The mutant copies reuse the objects of the test builds from the cache. They
# run after the tests, because a mutant that waits for a core runs into its
# wall-clock limit.
timed mutants bash dv/scripts/mutants.sh run

# A step that recorded nothing did not run, which fails
for step in tb_build unit top formal mutants; do
  grep -q . "$BUILD/results/$step.txt" 2> /dev/null || echo "FAIL ${step}_results" | tee -a "$res"
done
echo "step times (the top-level build and the proofs overlap the steps beside them):"
sed 's/^/  /' "$times"
echo "  total           $((SECONDS - begin))s"
bash dv/scripts/summary.sh
