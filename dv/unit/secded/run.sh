#!/bin/sh
here=$(cd "$(dirname "$0")" && pwd)
root=$(cd "$here/../../.." && pwd)
exec sh "$root/dv/unit/ldsp_unit_run.sh" "${1:?build folder}" secded ldsp_secded_tb \
  -I"$root/rtl/include" \
  "$root/rtl/common/ldsp_secded_enc.v" "$root/rtl/common/ldsp_secded_dec.v" \
  "$here/ldsp_secded_check.sv" "$here/ldsp_secded_tb.sv"
