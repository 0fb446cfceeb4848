#!/bin/sh
here=$(cd "$(dirname "$0")" && pwd)
root=$(cd "$here/../../.." && pwd)
exec sh "$root/dv/unit/ldsp_unit_run.sh" "${1:?build folder}" axi ldsp_axi_tb \
  -I"$root/rtl/include" \
  "$root/rtl/common/ldsp_fifo.v" "$root"/rtl/bus/ldsp_axi*.v \
  "$root/dv/bind/ldsp_fifo_sva.sv" "$root/dv/bind/ldsp_axi_sva.sv" \
  "$here/ldsp_axi_tcm_model.sv" "$here/ldsp_axi_tb.sv"
