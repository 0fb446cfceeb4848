#!/bin/sh
here=$(cd "$(dirname "$0")" && pwd)
root=$(cd "$here/../../.." && pwd)
exec sh "$root/dv/unit/ldsp_unit_run.sh" "${1:?build folder}" vector ldsp_vector_tb \
  -I"$root/rtl/include" \
  "$root/rtl/common/ldsp_secded_enc.v" "$root/rtl/common/ldsp_secded_dec.v" \
  "$root/rtl/vector/ldsp_valu.v" "$root/rtl/vector/ldsp_valu_lane.v" \
  "$root/rtl/vector/ldsp_vperm.v" "$root/rtl/vector/ldsp_vslot_e1.v" \
  "$root/rtl/vector/ldsp_vrf.v" "$root/dv/bind/ldsp_valu_sva.sv" "$here/ldsp_vector_tb.sv"
