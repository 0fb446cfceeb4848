#!/usr/bin/env bash
# Lint, test, elaborate, measure coverage, run the proofs and the joined mutants, then print the
# closing count and the time of each step.
set -u
root=$(cd "$(dirname "$0")/../.." && pwd)
cd "$root"
export BUILD=$(realpath -m "${BUILD:-build}")
export JOBS=${JOBS:-$(nproc)}

# Every simulation is instrumented, so the tests and the coverage come from one
# run, and the mutant copies reuse the objects of these builds. Object folders
# are deleted as soon as their runs are done, because the disk is shared.
export LDSP_COVERAGE=1 LDSP_TIDY=1
# shellcheck source=dv/scripts/sim_env.sh
. dv/scripts/sim_env.sh
mkdir -p "$BUILD"

# FREE DISK
# A full run peaks at about 3 GB in the build folder, ccache included.
need_mb=${LDSP_CI_DISK_MB:-4096}
free_mb=$(df -Pm "$BUILD" 2> /dev/null | awk 'NR == 2 {print $4}')
if ! [[ $free_mb =~ ^[0-9]+$ ]]; then
  echo "FAIL disk: the free space under $BUILD cannot be read"
  echo "0 passed, 1 failed"
  exit 1
fi
if [ "$free_mb" -lt "$need_mb" ]; then
  echo "FAIL disk: $free_mb MB free under $BUILD, and make ci needs $need_mb MB"
  echo "0 passed, 1 failed"
  exit 1
fi

rm -rf "$BUILD/results" "$BUILD/coverage/dat"
mkdir -p "$BUILD/results" "$BUILD/coverage/dat"
res=$BUILD/results/checks.txt
times=$BUILD/ci_times.txt
printf '%-15s %5s MB at the start\n' "free disk" "$free_mb" > "$times"
begin=$SECONDS

# Build folder size, sampled every 10 s
peak=$BUILD/peak_kb.txt
echo 0 > "$peak"
(
  top=0
  while :; do
    size=$(du -sk "$BUILD" 2> /dev/null | cut -f1)
    if [ "${size:-0}" -gt "$top" ]; then
      top=$size
      echo "$top" > "$peak"
    fi
    sleep 10
  done
) &
sampler=$!
trap 'kill "$sampler" 2> /dev/null' EXIT

# CORE TOKENS
# One token per core. Every unit test, top-level test, mutant build and mutant
# run holds one while it runs (sim_env.sh), and the proofs hold two. A mutant
# copy of the top-level testbench also holds a build token, and at most half
# as many copies as cores build at once, because each takes about 500 MB
# until only its executable is kept.
export LDSP_TOKENS=$BUILD/cores LDSP_BUILD_TOKENS=$BUILD/builds
rm -f "$LDSP_TOKENS" "$LDSP_BUILD_TOKENS"
mkfifo "$LDSP_TOKENS" "$LDSP_BUILD_TOKENS"
exec {tokens}<> "$LDSP_TOKENS"
exec {builds}<> "$LDSP_BUILD_TOKENS"
printf "%${JOBS}s" "" | tr ' ' x >&"$tokens"
printf "%$(((JOBS + 1) / 2))s" "" | tr ' ' x >&"$builds"

# Runs a command holding COUNT tokens
with_cores() {  # count command...
  local count=$1 taken="" token
  shift
  while [ ${#taken} -lt "$count" ]; do
    read -r -n 1 -u "$tokens" token
    taken+=$token
  done
  "$@"
  printf '%s' "$taken" >&"$tokens"
}

check() {  # name command...
  local name=$1
  shift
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

# The top-level testbench build holds no token, because it is the longest path
# and most of it is the one large file of its test process on a single core.
# The short checks run beside it, the proofs on two cores and the unit tests on
# the remaining ones.
timed tb_build bash dv/scripts/run_suite.sh build > "$BUILD/tb_build.log" 2>&1 &
tb_pid=$!
(
  timed lint_verilator check lint_verilator make -s lint-verilator
  timed lint_slang check lint_slang make -s lint-slang
  timed elab check elab make -s elab
) > "$BUILD/short.log" 2>&1 &
short_pid=$!

# abc pdr on the data TCM arbiter slows down many times over on a loaded
# machine, so that proof runs first, beside the build and the short checks
# only. The unit tests and the other proofs start when it ends, and still end
# before the build.
timed formal_first with_cores 1 bash dv/scripts/formal.sh first > "$BUILD/formal_first.log" 2>&1
formal_jobs=$((JOBS > 4 ? 2 : 1))
JOBS=$formal_jobs timed formal_rest with_cores "$formal_jobs" bash dv/scripts/formal.sh rest > "$BUILD/formal.log" 2>&1 &
formal_pid=$!
timed test_unit bash dv/scripts/run_suite.sh unit
wait $short_pid
cat "$BUILD/short.log"
wait $tb_pid
cat "$BUILD/tb_build.log"

# The mutant copies take the objects of the test builds from the cache, which
# now holds them all, and share the cores with the top-level tests.
timed mutants bash dv/scripts/mutants.sh run > "$BUILD/mutants.log" 2>&1 &
mutants_pid=$!
timed test_top bash dv/scripts/run_suite.sh tests
timed coverage check coverage bash dv/scripts/coverage.sh merge
sed -n '/^RTL lines/,/Total:/p' "$BUILD/coverage/report.txt" 2> /dev/null
grep -E '^(MET|FAIL)|^  ([0-9]+ of [0-9]+ bins hit|waived:)' "$BUILD/coverage/report.txt" 2> /dev/null
wait $formal_pid
cat "$BUILD/formal_first.log" "$BUILD/formal.log"
wait $mutants_pid
cat "$BUILD/mutants.log"

# A step that recorded nothing did not run, which fails
for step in tb_build unit top formal_first formal_rest mutants; do
  grep -q . "$BUILD/results/$step.txt" 2> /dev/null || echo "FAIL ${step}_results" | tee -a "$res"
done
kill "$sampler" 2> /dev/null
printf '%-15s %5s MB, sampled every 10 s\n' "peak build" $(($(cat "$peak") / 1024)) >> "$times"
echo "step times (the top-level build, the short checks and the proofs overlap the unit tests, and the mutants overlap the top-level tests):"
sed 's/^/  /' "$times"
echo "  total           $((SECONDS - begin))s"
bash dv/scripts/summary.sh
