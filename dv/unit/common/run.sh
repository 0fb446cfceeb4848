#!/bin/sh
here=$(cd "$(dirname "$0")" && pwd)
root=$(cd "$here/../../.." && pwd)
LDSP_SIM_ARGS=+sram_seed=5 exec sh "$root/dv/unit/ldsp_unit_run.sh" "${1:?build folder}" \
  common ldsp_common_tb \
  -I"$root/rtl/include" -I"$root/dv/models" -y "$root/dv/models" \
  "$root/rtl/common/ldsp_sram_1p.v" "$root/rtl/common/ldsp_sync.v" \
  "$here/ldsp_sram_check.sv" "$here/ldsp_common_tb.sv"
