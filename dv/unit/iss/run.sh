#!/bin/sh
here=$(cd "$(dirname "$0")" && pwd)
root=$(cd "$here/../../.." && pwd)
exec sh "$root/dv/unit/ldsp_unit_run.sh" "${1:?build folder}" iss ldsp_iss_selftest \
  -I"$root/rtl/include" -I"$root/dv/tb" \
  "$root/dv/model/ldsp_iss.sv" "$root/dv/model/ldsp_iss_selftest.sv"
