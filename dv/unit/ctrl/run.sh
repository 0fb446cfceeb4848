#!/bin/sh
here=$(cd "$(dirname "$0")" && pwd)
root=$(cd "$here/../../.." && pwd)
exec sh "$root/dv/unit/ldsp_unit_run.sh" "${1:?build folder}" ctrl ldsp_ctrl_tb \
  -I"$root/rtl/include" \
  "$root/rtl/common/ldsp_secded_enc.v" "$root/rtl/common/ldsp_secded_dec.v" \
  "$root/rtl/mem/ldsp_tmr_reg.v" "$root/rtl/ctrl/ldsp_repair.v" "$root/rtl/ctrl/ldsp_ctrl_regs.v" \
  "$root/rtl/ctrl/ldsp_errctl.v" "$root/rtl/ctrl/ldsp_errctl_count.v" \
  "$root/rtl/pipe/ldsp_srf.v" "$root/dv/model/ldsp_iss.sv" "$here/ldsp_ctrl_tb.sv"
