#!/bin/sh
here=$(cd "$(dirname "$0")" && pwd)
root=$(cd "$here/../../.." && pwd)
exec sh "$root/dv/unit/ldsp_unit_run.sh" "${1:?build folder}" apb ldsp_apb_tb \
  -I"$root/rtl/include" \
  "$root/rtl/bus/ldsp_apb.v" "$root/dv/bind/ldsp_apb_sva.sv" "$here/ldsp_apb_tb.sv"
