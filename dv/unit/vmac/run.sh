#!/bin/sh
here=$(cd "$(dirname "$0")" && pwd)
root=$(cd "$here/../../.." && pwd)
exec sh "$root/dv/unit/ldsp_unit_run.sh" "${1:?build folder}" vmac ldsp_vmac_tb \
  -I"$root/rtl/include" -I"$here" \
  "$root/rtl/common/ldsp_secded_enc.v" "$root/rtl/common/ldsp_secded_dec.v" \
  "$root"/rtl/vector/ldsp_vmac*.v "$root/rtl/vector/ldsp_vslot_e1.v" \
  "$root/rtl/vector/ldsp_acc.v" "$root/dv/bind/ldsp_vmac_sva.sv" "$here/ldsp_vmac_tb.sv"
