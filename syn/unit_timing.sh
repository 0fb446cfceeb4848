#!/usr/bin/env bash
# Usage: syn/unit_timing.sh TREE MODULE OUTDIR
# Slow-corner timing of one module of TREE/rtl/ldsp_core.f with the unit port
# budgets of syn/ldsp_unit.sdc. The summary is OUTDIR/summary.txt.
set -eu
if [ $# -ne 3 ]; then
  sed -n 2,4p "$0"
  exit 2
fi
here=$(cd "$(dirname "$0")" && pwd)
tree=$(cd "$1" && pwd)
module=$2
out=$(realpath -m "$3")
mkdir -p "$out"
: "${PDK_ROOT:?PDK_ROOT must point at the PDK}"
: "${FLOW_HOME:?FLOW_HOME must point at OpenROAD-flow-scripts}"

libs=$PDK_ROOT/ihp-sg13g2/libs.ref
slow_std=$libs/sg13g2_stdcell/lib/sg13g2_stdcell_slow_1p08V_125C.lib
macros="1024x64 1024x16 1024x32 1024x8"
macro_libs=""
macro_lefs=""
for size in $macros; do
  macro_libs="$macro_libs $libs/sg13g2_sram/lib/RM_IHPSG13_1P_${size}_c2_bm_bist_slow_1p08V_125C.lib"
  macro_lefs="$macro_lefs $libs/sg13g2_sram/lef/RM_IHPSG13_1P_${size}_c2_bm_bist.lef"
done

# SYNTHESIS
# The module is flattened and mapped by abc against the clock period, which
# restructures the Brent-Kung carry trees that synth builds for adders.
cat > "$out/synth.ys" <<EOF
read_slang --top $module -f rtl/ldsp_core.f $here/ldsp_macros_bb.v
hierarchy -check -top $module
synth -booth -flatten -top $module
dfflibmap -liberty $slow_std
abc -liberty $slow_std -D 15625
hilomap -hicell sg13g2_tiehi L_HI -locell sg13g2_tielo L_LO
opt_clean -purge
tee -q -o $out/stat.txt stat -liberty $slow_std $(printf -- ' -liberty %s' $macro_libs)
write_verilog -noattr $out/${module}_syn.v
EOF
ulimit -s 65536
(cd "$tree" && TMPDIR=/tmp yosys -q -l "$out/yosys.log" -s "$out/synth.ys")

# TIMING
plat=$FLOW_HOME/platforms/ihp-sg13g2
cat > "$out/sta.tcl" <<EOF
read_lef $plat/lef/sg13g2_tech.lef
read_lef $plat/lef/sg13g2_stdcell.lef
foreach lef {$macro_lefs} { read_lef \$lef }
read_liberty $slow_std
foreach lib {$macro_libs} { read_liberty \$lib }
read_verilog $out/${module}_syn.v
link_design $module
set module $module
set out $out
source $here/unit_timing.tcl
EOF
openroad -no_init -exit "$out/sta.tcl" > "$out/sta.log" 2>&1 || {
  tail -n 20 "$out/sta.log"
  echo "unit_timing: OpenSTA failed, see $out/sta.log"
  exit 1
}
cat "$out/summary.txt"
