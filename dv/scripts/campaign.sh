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
tbdir=$build/tb
out=$build/campaign
mkdir -p "$tbdir" "$out/logs"

# the top-level testbench, rebuilt when a source is newer
if [ ! -x "$tbdir/Vldsp_tb" ] || [ -n "$(find "$root/rtl" "$root/dv" -newer "$tbdir/Vldsp_tb" -type f | head -1)" ]; then
  (cd "$root" && verilator --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style \
    -Wno-MULTIDRIVEN --x-initial unique --x-assign unique -O2 -j "$jobs" \
    --top-module ldsp_tb -f rtl/ldsp_core.f -f dv/ldsp_tb.f \
    -Mdir "$tbdir" -o Vldsp_tb) > "$tbdir/build.log" 2>&1 || { tail -30 "$tbdir/build.log"; exit 1; }
fi

cd "$root"
run_one() {
  local seed=$1 log=$out/logs/campaign_s$1.log
  timeout 900 "$tbdir/Vldsp_tb" +TEST=campaign_s"$seed" +verilator+seed+"$seed" \
    +verilator+rand+reset+2 +sram_seed="$seed" $extra > "$log" 2>&1
  grep -h "^CAMPAIGN" "$log" || echo "CAMPAIGN seed=$seed array=NONE class=crash"
}
export -f run_one
export tbdir out
extra=""
[ "$draw" = even ] && extra="+CAMPAIGN_EVEN"
export extra
seq "$first" $((first + runs - 1)) | xargs -P "$jobs" -n 1 bash -c 'run_one "$0"' > "$out/results.txt"

# counts per array and outcome
awk '
  { for (i = 1; i <= NF; i++) { split($i, kv, "="); f[kv[1]] = kv[2] }
    a = f["array"]; c = f["class"]; n[a, c]++; total[a]++; all[c]++; arrays[a] = 1; classes[c] = 1 }
  END {
    split("corrected trapped overwritten late silent log hang crash", order, " ")
    printf "%-6s %5s", "array", "runs"; for (k = 1; k <= 8; k++) printf " %11s", order[k]; printf "\n"
    for (a in arrays) { printf "%-6s %5d", a, total[a]; for (k = 1; k <= 8; k++) printf " %11d", n[a, order[k]]; printf "\n" }
    runs = 0; for (c in all) runs += all[c]
    printf "%-6s %5d", "all", runs; for (k = 1; k <= 8; k++) printf " %11d", all[order[k]]; printf "\n"
    read = runs - all["overwritten"] - all["late"]
    if (read > 0) printf "corrected and logged: %.2f %% of %d runs whose upset was read\n", 100 * all["corrected"] / read, read
  }' "$out/results.txt"
grep -E "class=(silent|log|hang|crash)" "$out/results.txt" | sort -t= -k2 -n
exit 0
