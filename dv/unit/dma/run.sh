#!/bin/sh
here=$(cd "$(dirname "$0")" && pwd)
root=$(cd "$here/../../.." && pwd)
exec sh "$root/dv/unit/ldsp_unit_run.sh" "${1:?build folder}" dma ldsp_dma_tb \
  -I"$root/rtl/include" -I"$root/dv/models" -y "$root/dv/models" -y "$root/rtl/common" \
  -y "$root/rtl/front" -y "$root/rtl/mem" -y "$root/rtl/bus" \
  "$root/dv/bind/ldsp_fifo_sva.sv" "$root/dv/bind/ldsp_axi_sva.sv" "$root/dv/bind/ldsp_dtcm_sva.sv" \
  "$here/ldsp_dma_tb.sv"
