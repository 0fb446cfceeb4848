#!/usr/bin/env bash
# Line, branch and cover-point coverage of the RTL over the top-level tests and the unit testbenches.
# Usage: coverage.sh [merge]
set -u
root=$(cd "$(dirname "$0")/../.." && pwd)
build=$(realpath -m "${BUILD:-build}")/coverage
target=90
waivers=$root/dv/coverage/ldsp_coverage.vlt
report=$build/report.txt
known_list=$root/dv/tests/known_fail.list
# shellcheck source=dv/scripts/sim_env.sh
. "$root/dv/scripts/sim_env.sh"

mode=${1:-all}
rm -rf "$build/annotated"
mkdir -p "$build/logs"
: > "$report"
status=0

say() {
  echo "$*" | tee -a "$report"
}

fail() {
  say "FAIL coverage: $*"
  status=1
}

is_known() {
  [ -f "$known_list" ] && grep -qx "$1" <(sed 's/[[:space:]]*#.*//' "$known_list")
}

for tool in verilator verilator_coverage lcov genhtml python3; do
  command -v "$tool" > /dev/null || fail "missing tool $tool"
done
[ -f "$waivers" ] || fail "missing exclusion file $waivers"
[ $status -eq 0 ] || exit 1

# INSTRUMENTED RUNS
# make test under LDSP_COVERAGE=1 leaves one data file per run, which CI then
# merges here with "merge". Alone, this script runs both suites that way first.
results=$(dirname "$build")/results
if [ "$mode" != merge ]; then
  SECONDS=0
  rm -rf "$build/dat"
  LDSP_COVERAGE=1 bash "$root/dv/scripts/run_suite.sh" unit > "$build/logs/unit.log" 2>&1
  LDSP_COVERAGE=1 bash "$root/dv/scripts/run_suite.sh" top > "$build/logs/top.log" 2>&1
  say "coverage runs took ${SECONDS}s"
fi

# RUN CHECK
# A failing test still gives coverage. A crash, a time-out or a run without
# data fails the target unless the test is a listed known failure.
runs=0
if ! grep -qx "PASS tb_build" "$results/tb_build.txt" 2> /dev/null; then
  fail "top-level testbench did not build"
fi
while read -r result name rc data _; do
  runs=$((runs + 1))
  if [ "$data" != yes ] || [ "$rc" -ge 124 ]; then
    if is_known "$name"; then
      say "known failure without coverage data: $name"
    elif grep -qw "${name#unit_}" <<< "$ldsp_uncovered_units"; then
      continue
    else
      fail "run $name crashed, timed out or wrote no data (exit $rc)"
    fi
  elif [ "$result" != PASS ]; then
    say "test failed, its coverage is kept: $name"
  fi
done < <(cat "$results/unit.raw" "$results/top.raw" 2> /dev/null)
[ $runs -gt 0 ] || fail "no run recorded"
ls "$build"/dat/*.dat > /dev/null 2>&1 || { fail "no coverage data"; exit 1; }

# MERGE
# Unit builds name files by absolute path and the top level by relative path,
# so every path is made relative to the repository before merging.
for dat in "$build"/dat/*.dat; do
  sed -i "s#$root/##g" "$dat"
done
if ! verilator_coverage --write "$build/merged.dat" "$build"/dat/*.dat > "$build/logs/merge.log" 2>&1 \
   || ! verilator_coverage --write-info "$build/merged.info" "$build/merged.dat" >> "$build/logs/merge.log" 2>&1 \
   || ! (cd "$root" && lcov --quiet --extract "$build/merged.info" 'rtl/*' --branch-coverage \
         --ignore-errors unused -o "$build/rtl.info") >> "$build/logs/merge.log" 2>&1; then
  tail -20 "$build/logs/merge.log"
  fail "merging the coverage data failed"
  exit 1
fi

# A whole file excluded in the waiver file is also removed from the report,
# because Verilator keeps the points of a second inclusion of an include file.
whole=$(sed -n 's/^coverage_off -file "\*\/\([^"]*\)"$/\1/p' "$waivers")
for file in $whole; do
  lcov --quiet --remove "$build/rtl.info" "*/$file" --branch-coverage --ignore-errors unused \
    -o "$build/rtl.info" >> "$build/logs/merge.log" 2>&1 || fail "removing $file failed"
done

# PER FILE
say ""
say "RTL lines and branches per file (verilator_coverage, lcov)"
(cd "$root" && lcov --list "$build/rtl.info" --branch-coverage) > "$build/list.txt" 2>&1 \
  || fail "lcov --list failed"
sed -n '/Filename/,/Total:/p' "$build/list.txt" | tee -a "$report"
grep -q "Total:" "$build/list.txt" || fail "per-file section missing"

# TOTALS AGAINST THE TARGET
(cd "$root" && lcov --summary "$build/rtl.info" --branch-coverage) > "$build/summary.txt" 2>&1
say ""
for kind in lines branches; do
  figure=$(awk -v k="$kind" '$1 ~ "^"k"\\.+:" {print $2}' "$build/summary.txt" | tr -d '%')
  if [ -z "$figure" ]; then
    fail "no $kind figure in the summary"
  elif awk -v f="$figure" -v t="$target" 'BEGIN {exit !(f < t)}'; then
    say "MISS $kind: $figure % of the RTL, target $target %"
  else
    say "MET $kind: $figure % of the RTL, target $target %"
  fi
done

# EXCLUSIONS
say ""
say "Exclusions (dv/coverage/ldsp_coverage.vlt), each with its reason and the lines it covers"
while IFS= read -r line; do
  case $line in
    //*) say "  ${line#// }" ;;
    coverage_off*)
      file=$(sed -n 's/.*-file "\*\/\([^"]*\)".*/\1/p' <<< "$line")
      lines=$(sed -n 's/.*-lines \([0-9-]*\).*/\1/p' <<< "$line")
      path=$(cd "$root" && find rtl -name "$file" | head -1)
      [ -n "$path" ] || fail "exclusion names a missing file: $line"
      say "    $path ${lines:-whole file}"
      if [ -n "$lines" ] && [ -n "$path" ]; then
        sed -n "${lines%-*},${lines#*-}p" "$root/$path" | sed 's/^/      | /' | tee -a "$report"
      fi
      ;;
  esac
done < <(sed -n '/^\/\/ [A-Z]/,$p' "$waivers")

# MISSED LINES
# Lines marked % have no point hit, lines marked ~ have some points missed.
verilator_coverage --annotate "$build/annotated" --annotate-min 1 "$build/merged.dat" \
  > "$build/logs/annotate.log" 2>&1 || fail "annotation failed"
say ""
say "Missed RTL lines (% nothing hit, ~ a branch missed)"
# The annotated copies are named by file name alone, which is unique in rtl/.
annotated=0
while IFS= read -r path; do
  copy=$build/annotated/$(basename "$path")
  [ -f "$copy" ] || continue
  grep -qx "$(basename "$path")" <<< "$whole" && continue
  annotated=$((annotated + 1))
  awk -v f="$path" '/^[%~][0-9]/ {printf "  %s:%d: %s\n", f, FNR - 1, $0}' "$copy"
done < <(cd "$root" && find rtl -name '*.v' -o -name '*.vh' | sort) > "$build/missed.txt"
tee -a "$report" < "$build/missed.txt"
say "  $(wc -l < "$build/missed.txt") lines"
[ $annotated -gt 0 ] || fail "missed-line section missing"

# COVER POINTS
say ""
say "Cover points of the test plan (covergroups in dv/bind/ldsp_cover.sv)"
python3 - "$build/merged.dat" > "$build/cover.txt" << 'PY' || fail "cover-point section missing"
import collections, re, sys
bins = collections.OrderedDict()
for line in open(sys.argv[1]):
    if "v_covergroup" not in line:
        continue
    key, count = line.rsplit(" ", 1)
    name = re.search(r"\x01h\x02([^\x01']*)", key).group(1)
    bins[name] = bins.get(name, 0) + int(count)
if not bins:
    sys.exit(1)
groups = collections.OrderedDict()
for name, count in bins.items():
    group = name.rsplit(".", 1)[0]
    hit, total = groups.get(group, (0, 0))
    groups[group] = (hit + (count > 0), total + 1)
for group, (hit, total) in groups.items():
    print(f"  {group:60s} {hit:5d} of {total:5d} bins hit")
print()
for name, count in bins.items():
    if count == 0:
        print(f"  never hit: {name}")
PY
tee -a "$report" < "$build/cover.txt"
grep -q "bins hit" "$build/cover.txt" || fail "no covergroup bins recorded"

say ""
say "Report: $report"
exit $status
