#!/bin/sh
set -u
build=${1:?build folder}
here=$(cd "$(dirname "$0")" && pwd)
root=$(cd "$here/../../.." && pwd)
mkdir -p "$build"
if ! verilator --binary --timing --assert -j 2 -Wno-fatal -Wno-lint -Wno-style \
    -I"$root/rtl/include" --top-module ldsp_axi_tb -Mdir "$build/obj_axi" \
    "$root/rtl/common/ldsp_fifo.v" "$root"/rtl/bus/ldsp_axi*.v \
    "$root/dv/bind/ldsp_fifo_sva.sv" "$root/dv/bind/ldsp_axi_sva.sv" \
    "$here/ldsp_axi_tcm_model.sv" "$here/ldsp_axi_tb.sv" >"$build/axi_build.log" 2>&1; then
  tail -n 20 "$build/axi_build.log"
  echo FAIL
  exit 1
fi
"$build/obj_axi/Vldsp_axi_tb" >"$build/axi_sim.log" 2>&1
status=$?
tail -n 12 "$build/axi_sim.log"
if [ "$status" -eq 0 ] && grep -qx PASS "$build/axi_sim.log"; then
  exit 0
fi
echo FAIL
exit 1
