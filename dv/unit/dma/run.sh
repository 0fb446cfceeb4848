#!/bin/sh
set -u
build=${1:?build folder}
here=$(cd "$(dirname "$0")" && pwd)
root=$(cd "$here/../../.." && pwd)
mkdir -p "$build"
if ! verilator --binary --timing --assert -j 2 -Wno-fatal -Wno-lint -Wno-style \
    -I"$root/rtl/include" -I"$root/dv/models" -y "$root/dv/models" -y "$root/rtl/common" \
    -y "$root/rtl/front" -y "$root/rtl/mem" -y "$root/rtl/bus" \
    --top-module ldsp_dma_tb -Mdir "$build/obj_dma" \
    "$root/dv/bind/ldsp_fifo_sva.sv" "$root/dv/bind/ldsp_axi_sva.sv" \
    "$here/ldsp_dma_tb.sv" >"$build/dma_build.log" 2>&1; then
  tail -n 20 "$build/dma_build.log"
  echo FAIL
  exit 1
fi
"$build/obj_dma/Vldsp_dma_tb" >"$build/dma_sim.log" 2>&1
status=$?
tail -n 12 "$build/dma_sim.log"
if [ "$status" -eq 0 ] && grep -qx PASS "$build/dma_sim.log"; then
  exit 0
fi
echo FAIL
exit 1
