#!/bin/sh
# Usage: dv/unit/tmr/run.sh BUILD_DIR [SG13G2_NETLIST [TABLE]]   (prints PASS or FAIL)
set -u
build=${1:?build folder}
netlist=${2:-}
here=$(cd "$(dirname "$0")" && pwd)
table=${3:-$here/ldsp_tmr_regs.txt}
root=$(cd "$here/../../.." && pwd)

# The store buffer comes from the core netlist of make synth when one is given, and is
# synthesized to generic cells otherwise.
if [ -n "$netlist" ]; then
  out="$build/tmr_sg13g2"
  cells=${PDK_ROOT:?PDK_ROOT must point at the PDK}/ihp-sg13g2/libs.ref/sg13g2_stdcell
  if [ ! -f "$netlist" ]; then
    echo "no netlist at $netlist"
    echo FAIL
    exit 1
  fi
  export NETLIST="$netlist" STDCELL_LIB="$cells/lib/sg13g2_stdcell_typ_1p20V_25C.lib"
  models="-gno-specify -DSG13G2 $cells/verilog/sg13g2_stdcell.v $cells/verilog/sg13g2_udp.v"
else
  out="$build/tmr"
  datdir=$(yosys-config --datdir)
  models="-DNETLIST $datdir/simcells.v $datdir/simlib.v"
fi
mkdir -p "$out"

# SYNTHESIS AND STRUCTURE
if ! ROOT="$root" OUT="$out" yosys -q -l "$out/syn.log" -c "$here/ldsp_tmr_syn.tcl" \
    >/dev/null 2>&1; then
  grep -E "ERROR|Assertion" "$out/syn.log" | head -n 5
  echo FAIL
  exit 1
fi

# NETLIST SIMULATION
# shellcheck disable=SC2086
if ! iverilog -g2012 -I"$root/rtl/include" -o "$out/tmr_net.vvp" \
    "$here/ldsp_tmr_tb.sv" "$out/ldsp_stbuf_syn.v" "$root/rtl/common/ldsp_secded_enc.v" \
    $models >"$out/sim_build.log" 2>&1; then
  tail -n 20 "$out/sim_build.log"
  echo FAIL
  exit 1
fi
vvp -n "$out/tmr_net.vvp" >"$out/sim.log" 2>&1
status=$?
tail -n 12 "$out/sim.log"
if [ "$status" -ne 0 ] || ! grep -qx PASS "$out/sim.log"; then
  echo FAIL
  exit 1
fi
[ -n "$netlist" ] || exit 0

# VOTED REGISTERS OF THE CORE
# Every register named in the table must be three distinct flops per bit in
# the core netlist.
if ! ROOT="$root" TABLE="$table" yosys -q -l "$out/core.log" -c "$here/ldsp_tmr_core.tcl" \
    >/dev/null 2>&1; then
  grep -E "^(voted|missing)|ERROR" "$out/core.log"
  echo FAIL
  exit 1
fi
grep -E "^voted" "$out/core.log"
echo PASS
