#!/usr/bin/env bash
# Lint, test, elaborate, measure coverage, run the proofs and the joined mutants, then print the
# closing count and the time of each step.
set -u
root=$(cd "$(dirname "$0")/../.." && pwd)
cd "$root"
export BUILD=$(realpath -m "${BUILD:-build}")
export JOBS=${JOBS:-$(nproc)}

# Simulation builds: cached objects, and no C++ optimization of the model,
# because the generated code is large and each run is short. The top-level
# testbench's test process alone is about 18 MB of C++, which takes many minutes
# to optimize.
if command -v ccache > /dev/null; then
  export OBJCACHE=ccache CCACHE_DIR=$BUILD/ccache
fi
export OPT_FAST=${OPT_FAST:--O0} OPT_SLOW=${OPT_SLOW:--O0}
# The generated makefiles assign their own levels, so these go in as make
# command-line variables.
export MAKEFLAGS="${MAKEFLAGS:-} OPT_FAST=$OPT_FAST OPT_SLOW=$OPT_SLOW"
rm -rf "$BUILD/results"
mkdir -p "$BUILD/results"
res=$BUILD/results/checks.txt
times=$BUILD/ci_times.txt
: > "$times"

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
  echo "$name $((SECONDS - start))s" >> "$times"
}

timed lint_verilator check lint_verilator make -s lint-verilator
timed lint_slang check lint_slang make -s lint-slang
timed elab check elab make -s elab
timed test_unit bash dv/scripts/run_suite.sh unit
timed test_top bash dv/scripts/run_suite.sh top
timed coverage check coverage bash dv/scripts/coverage.sh
sed -n '/^RTL lines/,/Total:/p' "$BUILD/coverage/report.txt" 2> /dev/null
grep -E '^(MISS|MET)' "$BUILD/coverage/report.txt" 2> /dev/null
timed formal bash dv/scripts/formal.sh
timed mutants bash dv/scripts/mutants.sh run
echo "step times:"
sed 's/^/  /' "$times"
bash dv/scripts/summary.sh
