#!/bin/sh
# Arguments: BUILD_DIR NAME TOP, then the Verilator options and files.
# Plusargs for the simulation go in LDSP_SIM_ARGS, extra Verilator options in
# LDSP_VERILATOR_FLAGS.
set -u
build=${1:?build folder}
name=${2:?test name}
top=${3:?top module}
shift 3
mkdir -p "$build"
build=$(cd "$build" && pwd)

# Sources are named from the tree root, so that every copy of the tree
# generates the same C++ and the object cache serves all of them.
root=$(cd "$(dirname "$0")/../.." && pwd)
cd "$root" || exit 1
for arg do
  shift
  case $arg in
    "$root"/*) arg=${arg#"$root"/} ;;
    -I"$root"/*) arg=-I${arg#-I"$root"/} ;;
  esac
  set -- "$@" "$arg"
done
# shellcheck disable=SC2086
if ! verilator --binary --timing --assert -j 2 -Wno-fatal -Wno-lint -Wno-style \
    ${LDSP_VERILATOR_FLAGS:-} --top-module "$top" -Mdir "$build/obj_$name" "$@" >"$build/${name}_build.log" 2>&1; then
  tail -n 20 "$build/${name}_build.log"
  echo FAIL
  exit 1
fi
# The run starts in the tree root, so coverage data is named into the build folder.
# shellcheck disable=SC2086
"$build/obj_$name/V$top" ${LDSP_SIM_ARGS:-} +verilator+coverage+file+"$build/coverage.dat" \
  >"$build/${name}_sim.log" 2>&1
status=$?
tail -n 12 "$build/${name}_sim.log"
if [ "$status" -eq 0 ] && grep -qx PASS "$build/${name}_sim.log"; then
  exit 0
fi
echo FAIL
exit 1
