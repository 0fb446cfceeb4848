#!/usr/bin/env bash
# Run upset-campaign seeds in parallel and count the outcomes per array.
# Usage: campaign.sh RUNS [FIRST_SEED] [even]
set -u
runs=${1:-1000}
first=${2:-1}
draw=${3:-}
root=$(cd "$(dirname "$0")/../.." && pwd)
build=$(realpath -m "${BUILD:-build}")
jobs=${JOBS:-2}
out=$build/campaign
tbdir=$out/tb
mkdir -p "$tbdir" "$out/logs"
if command -v ccache > /dev/null; then
  export OBJCACHE=ccache CCACHE_DIR=$build/ccache
fi

# TESTBENCH BUILD
# The initial-process coroutines hold every inlined test task (about 50 MB of C++) and run
# rarely, so they move to the slow class and are compiled without optimization. The design,
# the checkers and the model stay in the fast class at -O2, where the simulation spends its
# time. Each class keeps its own precompiled header at its own level.
build_tb() {
  (cd "$root" && verilator --cc --exe --main --timing --assert -Wno-fatal -Wno-lint -Wno-style \
    -Wno-MULTIDRIVEN --x-initial unique --x-assign unique -O2 --output-groups 0 \
    --top-module ldsp_tb -f rtl/ldsp_core.f -f dv/ldsp_tb.f -Mdir "$tbdir" -o Vldsp_tb) || return 1
  local hot=() cold=() name file
  for name in $(sed -n '/^VM_CLASSES_FAST/,/^$/p' "$tbdir/Vldsp_tb_classes.mk" | tr -d '\\' | tail -n +2); do
    file=$tbdir/$name.cpp
    if [[ $name == Vldsp_tb_ldsp_tb__[0-9]* ]] &&
       [ "$(grep -cE '^[A-Za-z].*\) \{$' "$file")" = \
         "$(grep -cE '^VlCoroutine .*_eval_initial.*\{$' "$file")" ]; then
      cold+=("$name")
    else
      hot+=("$name")
    fi
  done
  make -C "$tbdir" -f Vldsp_tb.mk -j "$jobs" OPT_FAST=-O2 OPT_SLOW=-O0 \
    VM_CLASSES_FAST="${hot[*]}" \
    VM_CLASSES_SLOW="$(sed -n '/^VM_CLASSES_SLOW/,/^$/p' "$tbdir/Vldsp_tb_classes.mk" | tr -d '\\' | tail -n +2 | xargs) ${cold[*]}" \
    Vldsp_tb
}

if [ ! -x "$tbdir/Vldsp_tb" ] || [ -n "$(find "$root/rtl" "$root/dv" -newer "$tbdir/Vldsp_tb" -type f | head -1)" ]; then
  rm -f "$tbdir/Vldsp_tb"
  build_tb > "$tbdir/build.log" 2>&1 || { tail -30 "$tbdir/build.log"; exit 1; }
fi
[ "$runs" -gt 0 ] || exit 0

# RUNS
# A run counts only when its test also ended. A class line followed by a failed check or
# assertion, or by no verdict at all, is counted as a crash.
cd "$root"
run_one() {
  local seed=$1 log=$out/logs/campaign_s$1.log line
  timeout 900 "$tbdir/Vldsp_tb" +TEST=campaign_s"$seed" +verilator+seed+"$seed" \
    +verilator+rand+reset+2 +sram_seed="$seed" $extra > "$log" 2>&1
  line=$(grep -h "^CAMPAIGN" "$log" | head -1)
  if [ -z "$line" ]; then
    echo "CAMPAIGN seed=$seed array=NONE class=crash"
  elif grep -qE "class=(corrected|swept|trapped|overwritten|late|voted)" <<< "$line" &&
       ! grep -q "^TEST campaign_s$seed PASS" "$log"; then
    echo "${line% class=*} class=crash"
  else
    echo "$line"
  fi
}
export -f run_one
export tbdir out
extra=""
[ "$draw" = even ] && extra="+CAMPAIGN_EVEN"
export extra
seq "$first" $((first + runs - 1)) | xargs -P "$jobs" -n 1 bash -c 'run_one "$0"' > "$out/results.txt"

# COUNTS PER ARRAY
# Swept upsets were read only by the closing scrubber pass or DMA read, so they count
# neither as corrected nor among the runs whose upset was read.
# A voted flop upset is outvoted by its two sister flops and is never read, so it is left
# out of that share as well.
awk '
  { for (i = 1; i <= NF; i++) { split($i, kv, "="); f[kv[1]] = kv[2] }
    a = f["array"]; c = f["class"]; n[a, c]++; total[a]++; all[c]++; arrays[a] = 1 }
  END {
    split("corrected swept trapped overwritten late voted silent log hang crash", order, " ")
    printf "%-6s %5s", "array", "runs"; for (k = 1; k <= 10; k++) printf " %11s", order[k]; printf "\n"
    for (a in arrays) { printf "%-6s %5d", a, total[a]; for (k = 1; k <= 10; k++) printf " %11d", n[a, order[k]]; printf "\n" }
    runs = 0; for (c in all) runs += all[c]
    printf "%-6s %5d", "all", runs; for (k = 1; k <= 10; k++) printf " %11d", all[order[k]]; printf "\n"
    read = runs - all["overwritten"] - all["late"] - all["swept"] - all["voted"]
    if (read > 0) printf "corrected and logged: %.2f %% of %d runs whose upset was read by the program\n", 100 * all["corrected"] / read, read
  }' "$out/results.txt"
grep -E "class=(silent|log|hang|crash)" "$out/results.txt" | sort -t= -k2 -n
exit 0
