#!/usr/bin/env bash
set -u
root=$(cd "$(dirname "$0")/../../.." && pwd)
build=$(realpath -m "${1:-build/unit/fetch}")
mkdir -p "$build"
cd "$root" || exit 1
if ! verilator --binary --timing --timescale 1ns/1ps --assert -Wno-fatal -Wno-lint -Wno-style -O2 -j 2 \
    --top-module ldsp_fetch_tb -Irtl/include -Idv/models \
    rtl/common/ldsp_secded_enc.v rtl/common/ldsp_secded_dec.v rtl/common/ldsp_sram_1p.v rtl/common/ldsp_fifo.v \
    dv/models/RM_IHPSG13_1P_1024x64_c2_bm_bist.v dv/models/RM_IHPSG13_1P_1024x16_c2_bm_bist.v \
    rtl/front/ldsp_ptcm.v rtl/front/ldsp_fetch.v rtl/front/ldsp_fetch_buf.v \
    rtl/front/ldsp_align.v rtl/front/ldsp_loop_ctl.v rtl/front/ldsp_loop_pred.v \
    dv/bind/ldsp_fetch_sva.sv dv/bind/ldsp_ptcm_sva.sv dv/unit/fetch/ldsp_fetch_tb.sv \
    -Mdir "$build/obj" -o Vldsp_fetch_tb > "$build/build.log" 2>&1; then
  tail -20 "$build/build.log"
  echo FAIL
  exit 1
fi
"$build/obj/Vldsp_fetch_tb" +sram_seed=7 2>&1 | tee "$build/run.log"
if grep -q '^PASS' "$build/run.log" && ! grep -qE 'FAIL|Assertion failed|%Error' "$build/run.log"; then
  exit 0
fi
echo FAIL
exit 1
