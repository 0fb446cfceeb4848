#!/bin/sh
set -u
build=${1:?build folder}
here=$(cd "$(dirname "$0")" && pwd)
root=$(cd "$here/../../.." && pwd)
mkdir -p "$build"
if ! verilator --binary --timing --assert -j 2 -Wno-fatal -Wno-lint -Wno-style \
    -I"$root/rtl/include" --top-module ldsp_secded_tb -Mdir "$build/obj_secded" \
    "$root/rtl/common/ldsp_secded_enc.v" "$root/rtl/common/ldsp_secded_dec.v" \
    "$here/ldsp_secded_check.sv" "$here/ldsp_secded_tb.sv" >"$build/secded_build.log" 2>&1; then
  tail -n 20 "$build/secded_build.log"
  echo FAIL
  exit 1
fi
"$build/obj_secded/Vldsp_secded_tb" >"$build/secded_sim.log" 2>&1
status=$?
tail -n 12 "$build/secded_sim.log"
if [ "$status" -eq 0 ] && grep -qx PASS "$build/secded_sim.log"; then
  exit 0
fi
echo FAIL
exit 1
