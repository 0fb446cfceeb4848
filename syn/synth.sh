#!/usr/bin/env bash
# Synthesize ldsp_core to SG13G2 cells and time it at the slow corner.
# Usage: synth.sh BUILD_DIR
set -eu
root=$(cd "$(dirname "$0")/.." && pwd)
out=$(realpath -m "${1:-build/synth}")
mkdir -p "$out"
: "${PDK_ROOT:?PDK_ROOT must point at the PDK}"
std=$PDK_ROOT/ihp-sg13g2/libs.ref/sg13g2_stdcell/lib
sram=$PDK_ROOT/ihp-sg13g2/libs.ref/sg13g2_sram/lib
slow_std=$std/sg13g2_stdcell_slow_1p08V_125C.lib
macros="1024x64 1024x16 1024x32 1024x8"
macro_libs=""
for m in $macros; do macro_libs="$macro_libs $sram/RM_IHPSG13_1P_${m}_c2_bm_bist_slow_1p08V_125C.lib"; done
stat_libs=$(printf ' -liberty %s' $macro_libs)

cd "$root"
{
  echo "read_slang --keep-hierarchy --top ldsp_core -f rtl/ldsp_core.f syn/ldsp_macros_bb.v"
  echo "hierarchy -check -top ldsp_core"
  echo "synth -booth -hieropt -top ldsp_core"
  echo "dfflibmap -liberty $slow_std"
  echo "abc -liberty $slow_std -D 15625"
  echo "hilomap -hicell sg13g2_tiehi L_HI -locell sg13g2_tielo L_LO"
  echo "opt_clean -purge"
  echo "tee -q -o $out/stat.txt stat -liberty $slow_std$stat_libs -top ldsp_core"
  echo "tee -q -o $out/stat.json stat -json -liberty $slow_std$stat_libs -top ldsp_core"
  echo "write_verilog -noattr $out/ldsp_core_syn.v"
} > "$out/synth.ys"
ulimit -s 65536
TMPDIR=/tmp yosys -q -l "$out/yosys.log" -s "$out/synth.ys"

# Fanout buffering before timing, because the netlist from abc has none
plat=${FLOW_HOME:?FLOW_HOME must point at OpenROAD-flow-scripts}/platforms/ihp-sg13g2
{
  echo "read_lef $plat/lef/sg13g2_tech.lef"
  echo "read_lef $plat/lef/sg13g2_stdcell.lef"
  for m in $macros; do echo "read_lef $PDK_ROOT/ihp-sg13g2/libs.ref/sg13g2_sram/lef/RM_IHPSG13_1P_${m}_c2_bm_bist.lef"; done
  echo "read_liberty $slow_std"
  for lib in $macro_libs; do echo "read_liberty $lib"; done
  echo "read_verilog $out/ldsp_core_syn.v"
  echo "link_design ldsp_core"
  echo "read_sdc $root/syn/ldsp_core.sdc"
  echo "set_max_fanout 12 [current_design]"
  echo "repair_design"
  echo "report_checks -path_delay max -group_path_count 5 -digits 3"
  echo "report_worst_slack -max -digits 3"
  echo "report_tns -digits 3"
  echo "report_design_area"
  echo "exit"
} > "$out/sta.tcl"
openroad -no_init -exit "$out/sta.tcl" > "$out/sta.log" 2>&1 || true
python3 "$root/syn/area_table.py" "$out/stat.json" | tee "$out/area.txt"
python3 "$root/syn/area_table.py" "$out/stat.json" 2 > "$out/area_units.txt"
grep -E "worst slack|^tns|Design area" "$out/sta.log"
