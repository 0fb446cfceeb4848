#!/bin/sh
# Usage: dv/unit/lsu/run.sh BUILD_DIR   (prints PASS or FAIL)
set -u
build=$(realpath -m "${1:?build folder}")
root=$(cd "$(dirname "$0")/../../.." && pwd)
mkdir -p "$build"
cd "$root" || exit 1
# shellcheck disable=SC2086
if ! verilator --binary --timing --assert -j 2 -Wno-fatal -Wno-lint -Wno-style \
    ${LDSP_VERILATOR_FLAGS:-} -Irtl/include -Idv/models -Idv/unit/lsu --top-module ldsp_lsu_tb \
    -Mdir "$build/obj_lsu" \
    rtl/common/ldsp_secded_enc.v rtl/common/ldsp_secded_dec.v \
    rtl/common/ldsp_sram_1p.v \
    dv/models/RM_IHPSG13_1P_1024x32_c2_bm_bist.v \
    dv/models/RM_IHPSG13_1P_1024x8_c2_bm_bist.v \
    rtl/mem/ldsp_*.v \
    dv/bind/ldsp_lsu_sva.sv dv/bind/ldsp_dtcm_sva.sv \
    dv/bind/ldsp_dtcm_arb_prop.sv dv/bind/ldsp_dtcm_ahead_prop.sv \
    dv/unit/lsu/ldsp_lsu_tb.sv >"$build/lsu_build.log" 2>&1; then
  tail -n 20 "$build/lsu_build.log"
  echo FAIL
  exit 1
fi
"$build/obj_lsu/Vldsp_lsu_tb" ${LSU_ARGS:-} +seed="${SEED:-1}" +sram_seed="${SEED:-1}" \
  +verilator+coverage+file+"$build/coverage.dat" >"$build/lsu_sim.log" 2>&1
status=$?
tail -n 12 "$build/lsu_sim.log"
if [ "$status" -eq 0 ] && grep -qx PASS "$build/lsu_sim.log"; then
  exit 0
fi
echo FAIL
exit 1
