#!/bin/sh
set -u
build=${1:?build folder}
here=$(cd "$(dirname "$0")" && pwd)
root=$(cd "$here/../../.." && pwd)
mkdir -p "$build"
if ! verilator --binary --timing --assert -j 2 -Wno-fatal -Wno-lint -Wno-style \
    -I"$root/rtl/include" -I"$root/dv/models" -y "$root/dv/models" \
    --top-module ldsp_common_tb -Mdir "$build/obj_common" \
    "$root/rtl/common/ldsp_sram_1p.v" "$root/rtl/common/ldsp_sync.v" \
    "$here/ldsp_sram_check.sv" "$here/ldsp_common_tb.sv" >"$build/common_build.log" 2>&1; then
  tail -n 20 "$build/common_build.log"
  echo FAIL
  exit 1
fi
"$build/obj_common/Vldsp_common_tb" +sram_seed=5 >"$build/common_sim.log" 2>&1
status=$?
tail -n 12 "$build/common_sim.log"
if [ "$status" -eq 0 ] && grep -qx PASS "$build/common_sim.log"; then
  exit 0
fi
echo FAIL
exit 1
