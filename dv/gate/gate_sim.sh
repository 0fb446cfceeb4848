#!/usr/bin/env bash
# Usage: gate_sim.sh BUILD_DIR NETLIST [TEST...]
set -u
root=$(cd "$(dirname "$0")/../.." && pwd)
out=$(realpath -m "${1:-build/gate}")
netlist=$(realpath -m "${2:-build/synth/ldsp_core_syn.v}")
shift 2 2>/dev/null || shift $#
tests=${*:-kernel_dot kernel_fir kernel_fft}
: "${PDK_ROOT:?PDK_ROOT must point at the PDK}"
cells=$PDK_ROOT/ihp-sg13g2/libs.ref/sg13g2_stdcell
jobs=${JOBS:-2}
mkdir -p "$out"
cd "$root"

if [ ! -f "$netlist" ]; then
  echo "GATE FAIL: no netlist at $netlist (run make synth first)"
  exit 1
fi
status=0

# RESET FROM X IN ICARUS
# Every cell flop is a UDP that starts at X. The cells' specify blocks are left out, so
# every cell switches in zero time.
if iverilog -g2012 -gno-specify -s ldsp_gate_reset_tb -I dv/models -o "$out/reset.vvp" \
  dv/gate/ldsp_gate_reset_tb.v "$netlist" "$cells/verilog/sg13g2_stdcell.v" \
  "$cells/verilog/sg13g2_udp.v" dv/models/RM_IHPSG13_1P_*.v > "$out/reset_build.log" 2>&1; then
  vvp -n "$out/reset.vvp" +sram_seed=1 > "$out/reset.log" 2>&1
  rm -f "$out/reset.vvp"
  grep '^gate reset' "$out/reset.log" | head -30
  if grep -q 'GATE RESET PASS' "$out/reset.log"; then
    grep 'GATE RESET PASS' "$out/reset.log"
  else
    grep 'GATE RESET FAIL' "$out/reset.log" || echo "GATE RESET FAIL (no verdict, see $out/reset.log)"
    status=1
  fi
else
  grep -v 'sorry: ifnone' "$out/reset_build.log" | tail -20
  echo "GATE RESET FAIL (Icarus build, see $out/reset_build.log)"
  status=1
fi

# FLAT NETLIST FOR VERILATOR
# Verilator cannot read the kit's UDP cell models, so Yosys takes the cell functions from
# the Liberty file and flattens them into the netlist. The SRAM macros stay as instances.
{
  echo "read_liberty -ignore_miss_func $cells/lib/sg13g2_stdcell_typ_1p20V_25C.lib"
  echo "read_verilog -lib syn/ldsp_macros_bb.v"
  echo "read_verilog $netlist"
  echo "hierarchy -top ldsp_core"
  echo "flatten"
  echo "opt_clean"
  echo "write_verilog -noattr $out/ldsp_core_flat.v"
} > "$out/flat.ys"
ulimit -s 65536
if ! TMPDIR=/tmp yosys -q -l "$out/flat.log" -s "$out/flat.ys" > /dev/null 2>&1; then
  tail -5 "$out/flat.log"
  echo "GATE TEST FAIL (netlist flattening, see $out/flat.log)"
  exit 1
fi

# TOP-LEVEL TEST ON THE NETLIST
export MAKEFLAGS="OPT_FAST=-O0 OPT_SLOW=-O0"
if ! verilator --binary --timing -Wno-fatal -Wno-lint -Wno-style -Wno-MULTIDRIVEN \
  --x-initial unique --x-assign unique -j "$jobs" --top-module ldsp_gate_tb \
  "$out/ldsp_core_flat.v" -f dv/gate/ldsp_gate_tb.f -Mdir "$out/tb" -o Vldsp_gate_tb \
  > "$out/tb_build.log" 2>&1; then
  grep '%Error' "$out/tb_build.log" | head -10
  echo "GATE TEST FAIL (Verilator build, see $out/tb_build.log)"
  exit 1
fi
# The flat netlist and the generated C++ run to about 1 GB, so only the binary is kept.
rm -f "$out/ldsp_core_flat.v" "$out"/tb/*.cpp "$out"/tb/*.o "$out"/tb/*.d
for test in $tests; do
  timeout 3600 "$out/tb/Vldsp_gate_tb" +TEST="$test" +verilator+seed+1 +verilator+rand+reset+2 \
    +sram_seed=1 > "$out/$test.log" 2>&1
  if grep -q "TEST $test PASS" "$out/$test.log"; then
    grep "TEST $test PASS" "$out/$test.log"
  else
    grep -m 8 "$test\|TEST" "$out/$test.log"
    echo "GATE TEST FAIL $test (see $out/$test.log)"
    status=1
  fi
done
exit $status
