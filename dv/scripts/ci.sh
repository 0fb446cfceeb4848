#!/usr/bin/env bash
# Lint, test, elaborate and run the joined mutants, then print the closing count.
set -u
root=$(cd "$(dirname "$0")/../.." && pwd)
cd "$root"
export BUILD=$(realpath -m "${BUILD:-build}")
export JOBS=${JOBS:-$(nproc)}

# Simulation builds: cached objects, and light C++ optimization because the
# generated code is large and each run is short
if command -v ccache > /dev/null; then
  export OBJCACHE=ccache CCACHE_DIR=$BUILD/ccache
fi
export OPT_FAST=${OPT_FAST:--O1} OPT_SLOW=${OPT_SLOW:--O0}
rm -rf "$BUILD/results"
mkdir -p "$BUILD/results"
res=$BUILD/results/checks.txt

check() {  # name command...
  local name=$1; shift
  if "$@" > "$BUILD/$name.log" 2>&1; then
    echo "PASS $name" | tee -a "$res"
  else
    echo "FAIL $name" | tee -a "$res"
    tail -20 "$BUILD/$name.log"
  fi
}

check lint_verilator make -s lint-verilator
check lint_slang make -s lint-slang
check elab make -s elab
bash dv/scripts/run_suite.sh unit
bash dv/scripts/run_suite.sh top
bash dv/scripts/mutants.sh run
bash dv/scripts/summary.sh
