#!/bin/sh
set -u
build=${1:?build folder}
here=$(cd "$(dirname "$0")" && pwd)
root=$(cd "$here/../../.." && pwd)
mkdir -p "$build"
if ! verilator --binary --timing --assert -j 2 -Wno-fatal -Wno-lint -Wno-style \
    -I"$root/rtl/include" --top-module ldsp_apb_tb -Mdir "$build/obj_apb" \
    "$root/rtl/bus/ldsp_apb.v" "$root/dv/bind/ldsp_apb_sva.sv" \
    "$here/ldsp_apb_tb.sv" >"$build/apb_build.log" 2>&1; then
  tail -n 20 "$build/apb_build.log"
  echo FAIL
  exit 1
fi
"$build/obj_apb/Vldsp_apb_tb" >"$build/apb_sim.log" 2>&1
status=$?
tail -n 12 "$build/apb_sim.log"
if [ "$status" -eq 0 ] && grep -qx PASS "$build/apb_sim.log"; then
  exit 0
fi
echo FAIL
exit 1
