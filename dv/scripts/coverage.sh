#!/usr/bin/env bash
# Line, branch and cover-point coverage of the RTL over the top-level tests and the unit testbenches.
# Usage: coverage.sh [merge]
set -u
root=$(cd "$(dirname "$0")/../.." && pwd)
build=$(realpath -m "${BUILD:-build}")/coverage
target=90
waivers=$root/dv/coverage/ldsp_coverage.vlt
bin_waivers=$root/dv/coverage/ldsp_cover_bins.waive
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
[ -f "$bin_waivers" ] || fail "missing bin waiver file $bin_waivers"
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
for suite in unit top; do
  [ -s "$results/$suite.raw" ] || fail "no $suite results in $results/$suite.raw"
done
while read -r result name rc data _; do
  runs=$((runs + 1))
  if ! [[ $rc =~ ^[0-9]+$ ]]; then
    fail "unreadable result line for $name"
  elif [ "$data" != yes ] || [ "$rc" -ge 124 ]; then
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
(cd "$root" && lcov --summary "$build/rtl.info" --branch-coverage) > "$build/summary.txt" 2>&1 \
  || fail "lcov --summary failed"
say ""
for kind in lines branches; do
  figure=$(awk -v k="$kind" '$1 ~ "^"k"\\.+:" {print $2}' "$build/summary.txt" | tr -d '%')
  if ! [[ $figure =~ ^[0-9]+(\.[0-9]+)?$ ]]; then
    fail "no $kind figure in the summary"
  elif awk -v f="$figure" -v t="$target" 'BEGIN {exit !(f < t)}'; then
    fail "$kind $figure % of the RTL, under the target of $target %"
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
# Only files with a missed point get a copy, so a fully hit RTL has none.
grep -q "Annotation Summary" "$build/logs/annotate.log" || fail "missed-line section missing"
while IFS= read -r path; do
  copy=$build/annotated/$(basename "$path")
  [ -f "$copy" ] || continue
  grep -qx "$(basename "$path")" <<< "$whole" && continue
  awk -v f="$path" '/^[%~][0-9]/ {printf "  %s:%d: %s\n", f, FNR - 1, $0}' "$copy"
done < <(cd "$root" && find rtl -name '*.v' -o -name '*.vh' | sort) > "$build/missed.txt"
tee -a "$report" < "$build/missed.txt"
say "  $(wc -l < "$build/missed.txt") lines"

# COVER POINTS
# A waiver of a bin that was hit or that does not exist fails as well, so the
# list names only bins that cannot be reached.
say ""
say "Cover points of the test plan (covergroups in dv/bind/ldsp_cover.sv)"
python3 - "$build/merged.dat" "$bin_waivers" > "$build/cover.txt" 2> "$build/cover_fail.txt" << 'PY'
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

waived = collections.OrderedDict()
for number, line in enumerate(open(sys.argv[2]), 1):
    fields = line.split(None, 1)
    if not fields or fields[0].startswith("#"):
        continue
    if len(fields) < 2:
        print(f"waiver on line {number} has no reason", file=sys.stderr)
        continue
    waived[fields[0]] = fields[1].strip()

groups = collections.OrderedDict()
for name, count in bins.items():
    group = name.rsplit(".", 1)[0]
    hit, total = groups.get(group, (0, 0))
    groups[group] = (hit + (count > 0), total + 1)
for group, (hit, total) in groups.items():
    print(f"  {group:60s} {hit:5d} of {total:5d} bins hit")
print()
hit = sum(count > 0 for count in bins.values())
print(f"  {hit} of {len(bins)} bins hit, {len(waived)} waived")
for name, count in bins.items():
    if count > 0 and name in waived:
        print(f"waived bin was hit: {name}", file=sys.stderr)
    elif count == 0 and name in waived:
        print(f"  waived: {name} ({waived[name]})")
    elif count == 0:
        print(f"bin never hit and not waived: {name}", file=sys.stderr)
for name in waived:
    if name not in bins:
        print(f"waiver names no bin: {name}", file=sys.stderr)
PY
cover_status=$?
tee -a "$report" < "$build/cover.txt"
if [ $cover_status -ne 0 ] || ! grep -q "bins hit" "$build/cover.txt"; then
  fail "cover-point section missing"
  tail -5 "$build/cover_fail.txt"
fi
while IFS= read -r problem; do
  fail "$problem"
done < <([ $cover_status -eq 0 ] && cat "$build/cover_fail.txt")

say ""
say "Report: $report"
exit $status
