#!/bin/sh
here=$(cd "$(dirname "$0")" && pwd)
root=$(cd "$here/../../.." && pwd)
exec sh "$root/dv/unit/ldsp_unit_run.sh" "${1:?build folder}" scrub ldsp_scrub_tb \
  -I"$root/rtl/include" \
  "$root/rtl/bus/ldsp_apb.v" "$root/rtl/ctrl/ldsp_scrub.v" "$root/rtl/ctrl/ldsp_scrub_walk.v" \
  "$root/rtl/ctrl/ldsp_inject.v" "$root/dv/bind/ldsp_apb_sva.sv" \
  "$root/dv/bind/ldsp_scrub_sva.sv" "$root/dv/bind/ldsp_inject_sva.sv" "$here/ldsp_scrub_tb.sv"
