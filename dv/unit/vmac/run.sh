#!/bin/sh
# Usage: dv/unit/vmac/run.sh BUILD_DIR   (prints PASS or FAIL)
set -u
build=${1:?build folder}
here=$(cd "$(dirname "$0")" && pwd)
root=$(cd "$here/../../.." && pwd)
mkdir -p "$build"
if ! verilator --binary --timing --assert -j 2 -Wno-fatal -Wno-lint -Wno-style \
    -I"$root/rtl/include" -I"$here" --top-module ldsp_vmac_tb -Mdir "$build/obj_vmac" \
    "$root/rtl/common/ldsp_secded_enc.v" "$root/rtl/common/ldsp_secded_dec.v" \
    "$root"/rtl/vector/ldsp_vmac*.v "$root/rtl/vector/ldsp_vslot_e1.v" \
    "$root/rtl/vector/ldsp_acc.v" \
    "$root/dv/bind/ldsp_vmac_sva.sv" "$here/ldsp_vmac_tb.sv" >"$build/vmac_build.log" 2>&1; then
  tail -n 20 "$build/vmac_build.log"
  echo FAIL
  exit 1
fi
"$build/obj_vmac/Vldsp_vmac_tb" >"$build/vmac_sim.log" 2>&1
status=$?
tail -n 12 "$build/vmac_sim.log"
if [ "$status" -eq 0 ] && grep -qx PASS "$build/vmac_sim.log"; then
  exit 0
fi
echo FAIL
exit 1
