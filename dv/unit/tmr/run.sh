#!/bin/sh
# Usage: dv/unit/tmr/run.sh BUILD_DIR   (prints PASS or FAIL)
set -u
build=${1:?build folder}
here=$(cd "$(dirname "$0")" && pwd)
root=$(cd "$here/../../.." && pwd)
out="$build/tmr"
mkdir -p "$out"

# SYNTHESIS AND STRUCTURE
if ! ROOT="$root" OUT="$out" yosys -q -l "$out/syn.log" -c "$here/ldsp_tmr_syn.tcl" \
    >/dev/null 2>&1; then
  grep -E "ERROR|Assertion" "$out/syn.log" | head -n 5
  echo FAIL
  exit 1
fi

# NETLIST SIMULATION
datdir=$(yosys-config --datdir)
if ! iverilog -g2012 -DNETLIST -I"$root/rtl/include" -o "$out/tmr_net.vvp" \
    "$here/ldsp_tmr_tb.sv" "$out/ldsp_stbuf_syn.v" "$root/rtl/common/ldsp_secded_enc.v" \
    "$datdir/simcells.v" "$datdir/simlib.v" >"$out/sim_build.log" 2>&1; then
  tail -n 20 "$out/sim_build.log"
  echo FAIL
  exit 1
fi
vvp -n "$out/tmr_net.vvp" >"$out/sim.log" 2>&1
status=$?
tail -n 12 "$out/sim.log"
if [ "$status" -eq 0 ] && grep -qx PASS "$out/sim.log"; then
  exit 0
fi
echo FAIL
exit 1
